// ============================================================================
// gsw_sram_model.sv : single-port RAM macro model for netlist runs
// ============================================================================

module gsw_sram_model #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [ WIDTH-1:0] wd_in,
  output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // An unknown enable or address spoils every word it may have touched, so
  // an unknown control input of the macro cannot pass unseen. The read
  // output is left unknown after a write, as the macro does not define it.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int word = 0; word < DEPTH; word++) begin
          mem[word] <= 'x;
        end
      end
    end
  end

endmodule

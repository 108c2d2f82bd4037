// ============================================================================
// gsw_axi_bfm.sv : AXI4-Lite manager with protocol checks
// ============================================================================

module gsw_axi_bfm
  import gsw_tb_pkg::*;
#(
  parameter int unsigned ADDR_W = 16
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  output logic              awvalid_o,
  input  logic              awready_i,
  output logic [ADDR_W-1:0] awaddr_o,
  output logic [2:0]        awprot_o,
  output logic              wvalid_o,
  input  logic              wready_i,
  output logic [31:0]       wdata_o,
  output logic [3:0]        wstrb_o,
  input  logic              bvalid_i,
  output logic              bready_o,
  input  logic [1:0]        bresp_i,
  output logic              arvalid_o,
  input  logic              arready_i,
  output logic [ADDR_W-1:0] araddr_o,
  output logic [2:0]        arprot_o,
  input  logic              rvalid_i,
  output logic              rready_o,
  input  logic [31:0]       rdata_i,
  input  logic [1:0]        rresp_i
);

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int unsigned max_delay = 0;
  int unsigned timeout   = 2000;

  bit          write_busy;
  bit          read_busy;

  initial begin
    awvalid_o = 1'b0;
    awaddr_o  = '0;
    awprot_o  = '0;
    wvalid_o  = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    bready_o  = 1'b0;
    arvalid_o = 1'b0;
    araddr_o  = '0;
    arprot_o  = '0;
    rready_o  = 1'b0;
  end

  function automatic int unsigned pick_delay();
    return (max_delay == 0) ? 0 : $urandom_range(max_delay);
  endfunction

  task automatic set_delays(input int unsigned cycles);
    max_delay = cycles;
  endtask

  // --------------------------------------------------------------------------
  // Write
  // --------------------------------------------------------------------------
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp, output bit ok);
    int unsigned waited;
    int unsigned aw_delay = pick_delay();
    int unsigned w_delay  = pick_delay();
    int unsigned b_delay  = pick_delay();
    bit          aw_done  = 1'b0;
    bit          w_done   = 1'b0;

    while (write_busy) @(posedge clk_i);
    write_busy = 1'b1;
    ok         = 1'b0;
    resp       = 2'b11;
    waited     = 0;

    // Address and data, each after its own delay
    while (!(aw_done && w_done) && waited < timeout) begin
      if (!aw_done && aw_delay == 0) begin
        awvalid_o <= 1'b1;
        awaddr_o  <= addr;
      end
      if (!w_done && w_delay == 0) begin
        wvalid_o <= 1'b1;
        wdata_o  <= data;
        wstrb_o  <= strb;
      end
      @(posedge clk_i);
      waited++;
      if (awvalid_o && awready_i) begin
        aw_done = 1'b1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        w_done = 1'b1;
        wvalid_o <= 1'b0;
      end
      if (aw_delay != 0) aw_delay--;
      if (w_delay != 0) w_delay--;
    end

    // Response
    while (aw_done && w_done && waited < timeout) begin
      if (b_delay == 0) bready_o <= 1'b1;
      else b_delay--;
      @(posedge clk_i);
      waited++;
      if (bready_o && bvalid_i) begin
        resp = bresp_i;
        ok   = 1'b1;
        bready_o <= 1'b0;
        break;
      end
    end

    if (!ok) begin
      tb_error($sformatf("AXI write to %h timed out", addr));
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      bready_o  <= 1'b0;
    end
    write_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------
  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp, output bit ok);
    int unsigned waited   = 0;
    int unsigned ar_delay = pick_delay();
    int unsigned r_delay  = pick_delay();
    bit          ar_done  = 1'b0;

    while (read_busy) @(posedge clk_i);
    read_busy = 1'b1;
    ok        = 1'b0;
    resp      = 2'b11;
    data      = '0;

    while (!ar_done && waited < timeout) begin
      if (ar_delay == 0) begin
        arvalid_o <= 1'b1;
        araddr_o  <= addr;
      end else begin
        ar_delay--;
      end
      @(posedge clk_i);
      waited++;
      if (arvalid_o && arready_i) begin
        ar_done = 1'b1;
        arvalid_o <= 1'b0;
      end
    end

    while (ar_done && waited < timeout) begin
      if (r_delay == 0) rready_o <= 1'b1;
      else r_delay--;
      @(posedge clk_i);
      waited++;
      if (rready_o && rvalid_i) begin
        data = rdata_i;
        resp = rresp_i;
        ok   = 1'b1;
        rready_o <= 1'b0;
        break;
      end
    end

    if (!ok) begin
      tb_error($sformatf("AXI read of %h timed out", addr));
      arvalid_o <= 1'b0;
      rready_o  <= 1'b0;
    end
    read_busy = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Subordinate checks
  // --------------------------------------------------------------------------
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;
  logic        b_hold_q;
  logic [1:0]  bresp_q;
  logic        r_hold_q;
  logic [33:0] rbeat_q;
  int unsigned out_of_reset;
  bit          reset_seen;

  // The switch's outputs are checked from the second clock edge in reset. A
  // switch started in a random state whose internal reset was already low sees
  // no falling edge, so in simulation its flops clear only at the first edge.
  int unsigned reset_edges;

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b0) begin
      reset_edges = 0;
    end else begin
      if (reset_edges > 0 &&
          (awready_i | wready_i | arready_i | bvalid_i | rvalid_i) === 1'b1) begin
        tb_error("AXI ready or valid asserted in reset");
      end
      reset_edges++;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count = 0;
      w_count  = 0;
      b_count  = 0;
      ar_count = 0;
      r_count  = 0;
      b_hold_q     = 1'b0;
      r_hold_q     = 1'b0;
      out_of_reset = 0;
      reset_seen   = 1'b1;
    end else if (reset_seen) begin
      // No ready in the edge that releases reset or the one after it
      if (out_of_reset < 2 && (awready_i | wready_i | arready_i) === 1'b1) begin
        tb_error("AXI ready asserted within two cycles of reset release");
      end
      if (out_of_reset < 2) out_of_reset++;

      if ($isunknown({awready_i, wready_i, bvalid_i, arready_i, rvalid_i})) begin
        tb_error("AXI handshake signal unknown");
      end
      if (b_hold_q && (bvalid_i !== 1'b1 || bresp_i !== bresp_q)) begin
        tb_error("AXI B channel changed before bready");
      end
      if (r_hold_q && (rvalid_i !== 1'b1 || {rresp_i, rdata_i} !== rbeat_q)) begin
        tb_error("AXI R channel changed before rready");
      end

      // Responses may only follow handshakes of earlier cycles
      if (bvalid_i === 1'b1 && (b_count >= aw_count || b_count >= w_count)) begin
        tb_error("AXI bvalid before its address and data were accepted");
      end
      if (rvalid_i === 1'b1 && r_count >= ar_count) begin
        tb_error("AXI rvalid before its address was accepted");
      end
      if (awvalid_o && awready_i) aw_count++;
      if (wvalid_o && wready_i) w_count++;
      if (arvalid_o && arready_i) ar_count++;
      if (bvalid_i && bready_o) b_count++;
      if (rvalid_i && rready_o) r_count++;

      b_hold_q = bvalid_i === 1'b1 && !bready_o;
      bresp_q  = bresp_i;
      r_hold_q = rvalid_i === 1'b1 && !rready_o;
      rbeat_q  = {rresp_i, rdata_i};
    end
  end

endmodule

// ============================================================================
// fakeregfile_128x64.sv : model of the one-read one-write register file
// ============================================================================

module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  localparam int unsigned DEPTH = 128;

  logic [63:0] mem[DEPTH];

  // Masked write
  // An unknown enable or address spoils every word, as in the RAM model.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        if (wmask_in[bit_index] !== 1'b0) begin
          mem[waddr_in][bit_index] <= (wmask_in[bit_index] === 1'b1) ? wdata_in[bit_index] : 1'bx;
        end
      end
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end
  end

  // Read
  // A read of the word written on the same edge is undefined in the macro,
  // so the bits under the write mask come out unknown.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        if (wen_in !== 1'b0 && waddr_in === raddr_in && wmask_in[bit_index] !== 1'b0) begin
          rdata_out[bit_index] <= 1'bx;
        end else begin
          rdata_out[bit_index] <= mem[raddr_in][bit_index];
        end
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule

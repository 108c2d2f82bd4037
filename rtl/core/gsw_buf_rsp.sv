// ============================================================================
// gsw_buf_rsp.sv : read responses to the engines and the walker
// ============================================================================

module gsw_buf_rsp #(
  parameter  int unsigned ENGINES = 9,
  parameter  int unsigned SOURCES = 16,
  parameter  int unsigned WIDTH   = 52,
  localparam int unsigned SRC_W   = $clog2(SOURCES),
  localparam int unsigned READERS = ENGINES + 1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // Grants of this cycle and the RAM each one reads
  input  logic [ENGINES-1:0]              gnt_i,
  input  logic [ENGINES-1:0][SRC_W-1:0]   src_i,
  input  logic                            walk_gnt_i,
  input  logic [SRC_W-1:0]                walk_src_i,

  // RAM outputs, a cycle after the grant
  input  logic [SOURCES-1:0][WIDTH-1:0]   data_i,

  // Responses with the valid bit on top, two cycles after the grant
  output logic [ENGINES-1:0][WIDTH:0]     rsp_o,
  output logic [WIDTH:0]                  walk_rsp_o
);

  logic [READERS-1:0]             granted;
  logic [READERS-1:0][SRC_W-1:0]  source;
  logic [READERS-1:0]             pend_q;
  logic [READERS-1:0][SRC_W-1:0]  pend_src_q;
  logic [READERS-1:0]             valid_q;
  logic [READERS-1:0][WIDTH-1:0]  data_q;

  assign granted = {walk_gnt_i, gnt_i};
  assign source  = {walk_src_i, src_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= '0;
      pend_src_q <= '0;
      valid_q    <= '0;
      data_q     <= '0;
    end else begin
      pend_q     <= granted;
      pend_src_q <= source;
      valid_q    <= pend_q;
      for (int reader = 0; reader < READERS; reader++) begin
        if (pend_q[reader]) begin
          data_q[reader] <= data_i[pend_src_q[reader]];
        end
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < ENGINES; reader++) begin
      rsp_o[reader] = {valid_q[reader], data_q[reader]};
    end
    walk_rsp_o = {valid_q[READERS-1], data_q[READERS-1]};
  end

endmodule

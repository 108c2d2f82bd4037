// ============================================================================
// gsw_egr_end.sv : written counts of closed lists per header entry
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_end
  import gsw_pkg::*;
  import gsw_core_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  /* verilator lint_off UNUSEDSIGNAL */
  input  ing_prog_t   [NUM_PORTS-1:0]   prog_i,  // index and count only
  /* verilator lint_on UNUSEDSIGNAL */
  input  hdr_rd_req_t [NUM_PORTS-1:0]   hdr_rd_i,
  input  logic        [NUM_PORTS-1:0]   hdr_rd_gnt_i,
  output cell_cnt_t   [NUM_PORTS-1:0]   end_o
);

  localparam int unsigned KEPT_W = $clog2(MAX_TLP_CELLS);
  cell_cnt_t [NUM_PORTS-1:0] looked_up;
  cell_cnt_t [NUM_PORTS-1:0] end_q;

  // ==========================================================================
  // Count table of each source
  // ==========================================================================
  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_src
    logic [HDR_ENTRIES-1:0][KEPT_W-1:0] written_q;
    logic [NUM_PORTS-1:0]               reader;
    hdr_idx_t                           read_idx;
    logic [KEPT_W-1:0]                  kept;

    // The named entry takes the progress count every cycle
    always_ff @(posedge clk_i) begin
      for (int entry = 0; entry < HDR_ENTRIES; entry++) begin
        if (prog_i[src].idx == hdr_idx_t'(entry)) begin
          written_q[entry] <= prog_i[src].cells_written[KEPT_W-1:0];
        end
      end
    end

    // One header read of a partition is granted a cycle
    always_comb begin
      reader   = '0;
      read_idx = '0;
      for (int engine = 0; engine < NUM_PORTS; engine++) begin
        reader[engine] = hdr_rd_i[engine].valid && hdr_rd_gnt_i[engine]
                         && (hdr_rd_i[engine].src == PORT_W'(src));
        read_idx |= reader[engine] ? hdr_rd_i[engine].idx : '0;
      end
    end

    // An entry holds the count of its last close once the progress moves on.
    // A closed list has at least one cell, so a full list is kept as zero.
    assign kept           = written_q[read_idx];
    assign looked_up[src] = (kept == '0) ? CELL_CNT_W'(MAX_TLP_CELLS) : CELL_CNT_W'(kept);

    `GSW_ASSERT(one_reader, $onehot0(reader))
    `GSW_ASSERT(count_within_tlp, prog_i[src].cells_written <= CELL_CNT_W'(MAX_TLP_CELLS))
  end

  // ==========================================================================
  // Answer to each engine, a cycle after its grant
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= '0;
    end else begin
      for (int engine = 0; engine < NUM_PORTS; engine++) begin
        end_q[engine] <= looked_up[hdr_rd_i[engine].src];
      end
    end
  end

  assign end_o = end_q;

endmodule

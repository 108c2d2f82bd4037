// ============================================================================
// gsw_buf_discard.sv : cell list walker for discarded TLPs
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_discard
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // Requests from the engines
  input  discard_req_t [NUM_ENGINES-1:0] discard_i,
  output logic         [NUM_ENGINES-1:0] discard_ready_o,

  // Header, accounting and link lookups
  output hdr_rd_req_t                    hdr_rd_o,
  input  logic                           hdr_gnt_i,
  // The walker needs group 0 only.
  /* verilator lint_off UNUSEDSIGNAL */
  input  hdr_rd_rsp_t                    hdr_rsp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output acct_rd_req_t                   acct_rd_o,
  input  logic                           acct_gnt_i,
  input  acct_rd_rsp_t                   acct_rsp_i,
  output cell_req_t                      link_rd_o,
  input  logic                           link_gnt_i,
  input  link_rd_rsp_t                   link_rsp_i,

  // Release of the collected cells
  output free_req_t                      free_o,
  input  logic                           free_ready_i
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_LOOKUP,
    WALK_LINK,
    WALK_LINK_WAIT,
    WALK_FREE
  } walk_state_e;

  walk_state_e                               state_q;
  port_id_t                                  src_q;
  hdr_idx_t                                  idx_q;
  logic                                      hdr_asked_q;
  logic                                      hdr_got_q;
  logic                                      acct_asked_q;
  logic                                      acct_got_q;
  cell_cnt_t                                 cells_q;
  logic [GROUP_IDX_W-1:0]                    group_q;
  cell_addr_t                                link_addr_q;
  logic [MAX_TLP_CELLS-1:0][CELL_ADDR_W-1:0] list_q;

  // ==========================================================================
  // Request selection
  // ==========================================================================

  logic [NUM_ENGINES-1:0]         req;
  logic [NUM_ENGINES-1:0]         pick;
  logic                           any;
  logic                           accept;
  discard_req_t                   chosen;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      req[engine] = discard_i[engine].valid;
    end
  end

  assign accept = (state_q == WALK_IDLE) && any;

  // The grant is used as a one-hot vector, so its index stays open.
  /* verilator lint_off PINCONNECTEMPTY */
  gsw_rr_arb #(
    .N(NUM_ENGINES)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req),
    .advance_i  (accept),
    .gnt_o      (pick),
    .gnt_idx_o  (),
    .gnt_valid_o(any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign discard_ready_o = accept ? pick : '0;

  always_comb begin
    chosen = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      chosen |= pick[engine] ? discard_i[engine] : '0;
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  logic      lookup_done;
  cell_cnt_t cells_now;

  assign cells_now   = acct_rsp_i.valid ? acct_rsp_i.cells : cells_q;
  assign lookup_done = (hdr_got_q || hdr_rsp_i.valid) && (acct_got_q || acct_rsp_i.valid);

  assign hdr_rd_o.valid  = (state_q == WALK_LOOKUP) && !hdr_asked_q;
  assign hdr_rd_o.src    = src_q;
  assign hdr_rd_o.idx    = idx_q;
  assign acct_rd_o.valid = (state_q == WALK_LOOKUP) && !acct_asked_q;
  assign acct_rd_o.src   = src_q;
  assign acct_rd_o.idx   = idx_q;
  assign link_rd_o.valid = state_q == WALK_LINK;
  assign link_rd_o.addr  = link_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= WALK_IDLE;
      src_q        <= '0;
      idx_q        <= '0;
      hdr_asked_q  <= 1'b0;
      hdr_got_q    <= 1'b0;
      acct_asked_q <= 1'b0;
      acct_got_q   <= 1'b0;
      cells_q      <= '0;
      group_q      <= '0;
      link_addr_q  <= '0;
      list_q       <= '0;
    end else begin
      unique case (state_q)
        WALK_IDLE: begin
          if (accept) begin
            state_q      <= WALK_LOOKUP;
            src_q        <= chosen.src;
            idx_q        <= chosen.idx;
            hdr_asked_q  <= 1'b0;
            hdr_got_q    <= 1'b0;
            acct_asked_q <= 1'b0;
            acct_got_q   <= 1'b0;
            group_q      <= '0;
            list_q       <= '0;
          end
        end

        WALK_LOOKUP: begin
          hdr_asked_q  <= hdr_asked_q || hdr_gnt_i;
          acct_asked_q <= acct_asked_q || acct_gnt_i;
          if (hdr_rsp_i.valid) begin
            hdr_got_q                 <= 1'b1;
            list_q[GROUP_CELLS-1:0]   <= hdr_rsp_i.group0;
            link_addr_q               <= hdr_rsp_i.group0[GROUP_CELLS-1];
          end
          if (acct_rsp_i.valid) begin
            acct_got_q <= 1'b1;
            cells_q    <= acct_rsp_i.cells;
          end
          if (lookup_done) begin
            state_q <= (cells_now > cell_cnt_t'(GROUP_CELLS)) ? WALK_LINK : WALK_FREE;
          end
        end

        WALK_LINK: begin
          if (link_gnt_i) begin
            state_q <= WALK_LINK_WAIT;
          end
        end

        WALK_LINK_WAIT: begin
          if (link_rsp_i.valid) begin
            group_q     <= group_q + 1'b1;
            link_addr_q <= link_rsp_i.next[GROUP_CELLS-1];
            for (int member = 0; member < GROUP_CELLS; member++) begin
              list_q[(int'(group_q) + 1) * GROUP_CELLS + member] <= link_rsp_i.next[member];
            end
            state_q <= (cells_q > cell_cnt_t'((int'(group_q) + 2) * GROUP_CELLS))
                       ? WALK_LINK : WALK_FREE;
          end
        end

        WALK_FREE: begin
          if (free_ready_i) begin
            state_q <= WALK_IDLE;
          end
        end

        default: begin
          state_q <= WALK_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Release
  // ==========================================================================

  always_comb begin
    free_o.valid = state_q == WALK_FREE;
    free_o.src   = src_q;
    free_o.idx   = idx_q;
    free_o.cells = list_q;
    for (int member = 0; member < MAX_TLP_CELLS; member++) begin
      free_o.cell_valid[member] = cell_cnt_t'(member) < cells_q;
    end
  end

  `GSW_ASSERT(cells_in_range, !acct_rsp_i.valid || acct_rsp_i.cells <= cell_cnt_t'(MAX_TLP_CELLS))
  `GSW_ASSERT_KNOWN(state_known, state_q)

endmodule

// ============================================================================
// gsw_ack_sched.sv : Ack and Nak scheduling with latency timer
// ============================================================================

`include "gsw_assert.svh"

module gsw_ack_sched
  import gsw_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            flush_i,
  input  logic     [15:0] limit_i,
  input  logic            good_i,
  input  logic            dup_i,
  input  logic            nak_i,
  input  seq_num_t        good_seq_i,
  output logic            valid_o,
  output logic            nak_o,
  output seq_num_t        seq_o,
  input  logic            taken_i
);

  localparam int unsigned TIMER_W = 16;

  // --------------------------------------------------------------------------
  // Last good sequence number
  // --------------------------------------------------------------------------
  // After a DLL reset NEXT_RCV_SEQ is 0, so the last good number is 4095.
  seq_num_t last_seq_q;
  seq_num_t last_seq_d;

  assign last_seq_d = good_i ? good_seq_i : last_seq_q;

  // --------------------------------------------------------------------------
  // Coalescing timer
  // --------------------------------------------------------------------------
  logic               owed_q;
  logic [TIMER_W-1:0] timer_q;
  logic               expired;
  logic               post_ack;
  logic               post_nak;
  logic               post_any;

  assign expired  = owed_q && (timer_q >= limit_i);
  assign post_nak = nak_i;
  assign post_ack = dup_i || expired;
  assign post_any = post_nak || post_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seq_q <= '1;
      owed_q     <= 1'b0;
      timer_q    <= '0;
    end else if (flush_i) begin
      last_seq_q <= '1;
      owed_q     <= 1'b0;
      timer_q    <= '0;
    end else begin
      last_seq_q <= last_seq_d;

      // Every request carries the newest good number, so it settles all owed TLPs
      if (post_any) begin
        owed_q  <= 1'b0;
        timer_q <= '0;
      end else if (good_i && !owed_q) begin
        owed_q  <= 1'b1;
        timer_q <= '0;
      end else if (owed_q && timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------
  // A waiting Nak is never turned into an Ack. Its sequence number still moves
  // up, because a Nak acknowledges everything up to the number it carries.
  logic     req_valid_q;
  logic     req_nak_q;
  seq_num_t req_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_nak_q   <= 1'b0;
      req_seq_q   <= '0;
    end else if (flush_i) begin
      req_valid_q <= 1'b0;
      req_nak_q   <= 1'b0;
      req_seq_q   <= '0;
    end else if (post_any) begin
      req_valid_q <= 1'b1;
      req_nak_q   <= post_nak || (req_valid_q && req_nak_q && !taken_i);
      req_seq_q   <= last_seq_d;
    end else if (taken_i) begin
      req_valid_q <= 1'b0;
      req_nak_q   <= 1'b0;
    end
  end

  assign valid_o = req_valid_q;
  assign nak_o   = req_nak_q;
  assign seq_o   = req_seq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(a_valid_known, valid_o)
  `GSW_ASSERT_KNOWN(a_taken_known, taken_i)
  `GSW_ASSERT(a_taken_needs_valid, taken_i |-> valid_o)
  `GSW_ASSERT(a_one_event, $onehot0({good_i, dup_i, nak_i}))
  `GSW_ASSERT(a_nak_held, valid_o && nak_o && !taken_i && !flush_i |=> valid_o && nak_o)
  `GSW_ASSERT(a_ack_held, valid_o && !taken_i && !flush_i |=> valid_o)
  `GSW_COVER(c_nak_over_ack, valid_o && nak_o && !taken_i && post_ack)

endmodule

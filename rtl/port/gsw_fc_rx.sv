// ============================================================================
// gsw_fc_rx.sv : receive credit engine of one VC
// ============================================================================

`include "gsw_assert.svh"

module gsw_fc_rx
  import gsw_pkg::*;
#(
  parameter int unsigned VC = 0
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  fc_release_t                    release_i,
  input  logic                           start_i,
  output logic                           latch_o,
  input  logic                           check_i,
  input  fc_charge_t                     charge_i,
  output logic                           overflow_o,
  input  fc_charge_t                     received_i,
  input  logic         [NUM_CLASSES-1:0] sent_i,
  input  hdr_credit_t                    sent_hdr_i,
  input  data_credit_t                   sent_data_i,
  output hdr_credit_t  [NUM_CLASSES-1:0] allocated_hdr_o,
  output data_credit_t [NUM_CLASSES-1:0] allocated_data_o,
  output hdr_credit_t  [NUM_CLASSES-1:0] pending_hdr_o,
  output data_credit_t [NUM_CLASSES-1:0] pending_data_o,
  output logic         [NUM_CLASSES-1:0] due_o,
  output logic         [NUM_CLASSES-1:0] urgent_o
);

  // --------------------------------------------------------------------------
  // Thresholds
  // --------------------------------------------------------------------------
  // UpdateFC is due once a quarter of the initial advertisement waits, and
  // urgent once the partner is left with less than an eighth (for data, less
  // than one maximum payload).
  typedef hdr_credit_t [NUM_CLASSES-1:0] hdr_table_t;
  typedef data_credit_t [NUM_CLASSES-1:0] data_table_t;

  function automatic int unsigned at_least_one(input int unsigned value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic logic [NUM_CLASSES-1:0] build_data_infinite();
    logic [NUM_CLASSES-1:0] flags;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      flags[cls] = INIT_DATA_CREDITS[VC][cls] == 0;
    end
    return flags;
  endfunction

  function automatic hdr_table_t build_hdr_table(input int unsigned shift);
    hdr_table_t table_out;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      table_out[cls] = hdr_credit_t'(at_least_one(INIT_HDR_CREDITS[VC][cls] >> shift));
    end
    return table_out;
  endfunction

  function automatic data_table_t build_data_table(input int unsigned shift,
                                                   input int unsigned ceiling);
    data_table_t table_out;
    int unsigned value;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      value          = at_least_one(INIT_DATA_CREDITS[VC][cls] >> shift);
      table_out[cls] = data_credit_t'((value > ceiling) ? ceiling : value);
    end
    return table_out;
  endfunction

  localparam logic [NUM_CLASSES-1:0] DATA_INFINITE = build_data_infinite();
  localparam hdr_table_t HDR_DUE = build_hdr_table(2);
  localparam hdr_table_t HDR_LOW = build_hdr_table(3);
  localparam data_table_t DATA_DUE = build_data_table(2, 1 << DATA_CREDIT_W);
  localparam data_table_t DATA_LOW = build_data_table(3, MAX_DATA_CREDITS);

  localparam hdr_credit_t HDR_HALF = hdr_credit_t'(1 << (HDR_CREDIT_W - 1));
  localparam data_credit_t DATA_HALF = data_credit_t'(1 << (DATA_CREDIT_W - 1));

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  hdr_credit_t  [NUM_CLASSES-1:0] allocated_hdr_q;
  data_credit_t [NUM_CLASSES-1:0] allocated_data_q;
  hdr_credit_t  [NUM_CLASSES-1:0] received_hdr_q;
  data_credit_t [NUM_CLASSES-1:0] received_data_q;
  hdr_credit_t  [NUM_CLASSES-1:0] pending_hdr_q;
  data_credit_t [NUM_CLASSES-1:0] pending_data_q;

  // --------------------------------------------------------------------------
  // Per-class inputs
  // --------------------------------------------------------------------------
  hdr_credit_t  [NUM_CLASSES-1:0] freed_hdr;
  data_credit_t [NUM_CLASSES-1:0] freed_data;
  hdr_credit_t  [NUM_CLASSES-1:0] arrived_hdr;
  data_credit_t [NUM_CLASSES-1:0] arrived_data;
  hdr_credit_t  [NUM_CLASSES-1:0] sent_hdr;
  data_credit_t [NUM_CLASSES-1:0] sent_data;
  hdr_credit_t  [NUM_CLASSES-1:0] backing_hdr;
  data_credit_t [NUM_CLASSES-1:0] backing_data;
  logic         [NUM_CLASSES-1:0] backed;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      freed_hdr[cls] = hdr_credit_t'(release_i.hdr[VC][cls]);
      freed_data[cls] = DATA_INFINITE[cls] ? '0 : data_credit_t'(release_i.data[VC][cls]);
      arrived_hdr[cls] = '0;
      arrived_data[cls] = '0;
      if (received_i.valid && received_i.vc == vc_id_t'(VC) && received_i.cls == tlp_class_e'(cls)) begin
        arrived_hdr[cls]  = hdr_credit_t'(1);
        arrived_data[cls] = DATA_INFINITE[cls] ? '0 : data_credit_t'(received_i.data_credits);
      end
      sent_hdr[cls] = sent_i[cls] ? sent_hdr_i : '0;
      sent_data[cls] = sent_i[cls] && !DATA_INFINITE[cls] ? sent_data_i : '0;

      // Pending credits plus the unused old advertisement
      backing_hdr[cls]  = pending_hdr_q[cls] + freed_hdr[cls]
                        + (allocated_hdr_q[cls] - received_hdr_q[cls] - arrived_hdr[cls]);
      backing_data[cls] = pending_data_q[cls] + freed_data[cls]
                        + (allocated_data_q[cls] - received_data_q[cls] - arrived_data[cls]);
      backed[cls] = (backing_hdr[cls] != '0) && (DATA_INFINITE[cls] || backing_data[cls] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Advertisement latch
  // --------------------------------------------------------------------------
  // FC init advertises every backed credit at once. The unused part of the old
  // link's advertisement is folded in here rather than at link-down, so a pass
  // reported a cycle late is still counted against the old link.
  assign latch_o = start_i && (&backed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        allocated_hdr_q[cls] <= '0;
        allocated_data_q[cls] <= '0;
        received_hdr_q[cls] <= '0;
        received_data_q[cls] <= '0;
        pending_hdr_q[cls] <= hdr_credit_t'(INIT_HDR_CREDITS[VC][cls]);
        pending_data_q[cls] <= data_credit_t'(INIT_DATA_CREDITS[VC][cls]);
      end
    end else if (latch_o) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        allocated_hdr_q[cls] <= backing_hdr[cls];
        allocated_data_q[cls] <= DATA_INFINITE[cls] ? '0 : backing_data[cls];
        received_hdr_q[cls] <= '0;
        received_data_q[cls] <= '0;
        pending_hdr_q[cls] <= '0;
        pending_data_q[cls] <= '0;
      end
    end else begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        allocated_hdr_q[cls] <= allocated_hdr_q[cls] + sent_hdr[cls];
        allocated_data_q[cls] <= allocated_data_q[cls] + sent_data[cls];
        received_hdr_q[cls] <= received_hdr_q[cls] + arrived_hdr[cls];
        received_data_q[cls] <= received_data_q[cls] + arrived_data[cls];
        pending_hdr_q[cls] <= pending_hdr_q[cls] + freed_hdr[cls] - sent_hdr[cls];
        pending_data_q[cls] <= pending_data_q[cls] + freed_data[cls] - sent_data[cls];
      end
    end
  end

  assign allocated_hdr_o = allocated_hdr_q;
  assign allocated_data_o = allocated_data_q;
  assign pending_hdr_o = pending_hdr_q;
  assign pending_data_o = pending_data_q;

  // --------------------------------------------------------------------------
  // Overflow check
  // --------------------------------------------------------------------------
  // A charge overflows when Credits Allocated minus Credits Received, with the
  // new TLP counted, is at least half the field.
  tlp_class_e   charge_cls;
  hdr_credit_t  hdr_left;
  data_credit_t data_left;
  logic         charge_hit;
  logic         overflow_d;

  assign charge_cls = charge_i.cls;
  assign charge_hit = check_i && charge_i.valid && (charge_i.vc == vc_id_t'(VC));

  always_comb begin
    hdr_left   = '0;
    data_left  = '0;
    overflow_d = 1'b0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      if (charge_cls == tlp_class_e'(cls)) begin
        hdr_left = allocated_hdr_q[cls] - received_hdr_q[cls] - hdr_credit_t'(1);
        data_left  = allocated_data_q[cls] - received_data_q[cls] - data_credit_t'(charge_i.data_credits);
        overflow_d = (hdr_left >= HDR_HALF) || (!DATA_INFINITE[cls] && (data_left >= DATA_HALF));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_o <= 1'b0;
    end else begin
      overflow_o <= charge_hit && overflow_d;
    end
  end

  // --------------------------------------------------------------------------
  // UpdateFC requests
  // --------------------------------------------------------------------------
  hdr_credit_t  [NUM_CLASSES-1:0] view_hdr;
  data_credit_t [NUM_CLASSES-1:0] view_data;
  logic         [NUM_CLASSES-1:0] due_d;
  logic         [NUM_CLASSES-1:0] urgent_d;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      view_hdr[cls] = allocated_hdr_q[cls] - received_hdr_q[cls];
      view_data[cls] = allocated_data_q[cls] - received_data_q[cls];
      due_d[cls]     = (pending_hdr_q[cls] >= HDR_DUE[cls])
                    || (!DATA_INFINITE[cls] && pending_data_q[cls] >= DATA_DUE[cls]);
      urgent_d[cls]  = ((pending_hdr_q[cls] != '0) && (view_hdr[cls] < HDR_LOW[cls]))
                    || (!DATA_INFINITE[cls] && (pending_data_q[cls] != '0)
                        && (view_data[cls] < DATA_LOW[cls]));
    end
  end

  // The flags lag the counters by a cycle, so a class is masked in the cycle
  // its UpdateFC is taken to avoid sending it twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_o    <= '0;
      urgent_o <= '0;
    end else begin
      due_o    <= due_d & ~sent_i;
      urgent_o <= urgent_d & ~sent_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT(a_one_sent, $onehot0(sent_i))
  `GSW_ASSERT(a_no_latch_and_sent, latch_o |-> sent_i == '0)

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class_check
    // Pending credits never wrap, because every credit type is conserved at
    // its initial value, which is below half the field.
    `GSW_ASSERT(a_pend_hdr_no_wrap,
                {1'b0, pending_hdr_q[cls]} + {1'b0, freed_hdr[cls]} < (1 << (HDR_CREDIT_W - 1)))
    `GSW_ASSERT(a_pend_data_no_wrap,
                {1'b0, pending_data_q[cls]} + {1'b0, freed_data[cls]} < (1 << (DATA_CREDIT_W - 1)))
    `GSW_ASSERT(a_sent_hdr_pending, sent_i[cls] |-> sent_hdr_i <= pending_hdr_q[cls])
    `GSW_ASSERT(a_sent_data_pending,
                sent_i[cls] && !DATA_INFINITE[cls] |-> sent_data_i <= pending_data_q[cls])
    `GSW_ASSERT(a_latch_backed, latch_o |-> backing_hdr[cls] < HDR_HALF)
    `GSW_COVER(c_urgent, urgent_o[cls])
    `GSW_COVER(c_due, due_o[cls])
  end

endmodule

// ============================================================================
// gsw_tl_rx.sv : ingress transaction layer
// ============================================================================

`include "gsw_assert.svh"

module gsw_tl_rx
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_tl_pkg::*;
  import gsw_tl_rx_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  route_table_t  route_i,
  // Only the TC map fields of the next table are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  bridge_route_t next_route_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Receive data link layer
  input  tlp_beat_t     tlp_i,
  input  tlp_verdict_t  verdict_i,

  // Receive credit engine
  output fc_charge_t    charge_o,
  input  logic          overflow_i,
  output fc_charge_t    received_o,
  input  fc_release_t   release_i,
  output fc_release_t   release_o,

  // Core
  output ing_cell_t     ing_cell_o,
  output ing_desc_t     ing_desc_o,
  output ing_end_t      ing_end_o,

  // Events and counts
  output port_err_t     err_o,
  output logic          tlp_rx_o,
  output tlp_bytes_t    bytes_rx_o
);

  localparam int unsigned DW_COUNT_W  = 12;
  localparam int unsigned BEAT_IDX_W  = 8;
  localparam int unsigned CELL_IDX_W  = 5;

  typedef logic [DW_COUNT_W-1:0] dw_count_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [CELL_IDX_W-1:0] cell_idx_t;

  // Header fields decoded on the first beat
  typedef struct packed {
    entry_dws_t  dws;
    logic        prefixed;
    logic        four_dw;
    logic        has_data;
    logic        digest;
    pay_dw_t     pay_dw;
    logic        format_bad;
    logic        too_long;
    logic        tc_bad;
    vc_id_t      vc;
    tlp_class_e  cls;
    len_credit_t data_credits;
    logic [15:0] order_id;
  } hdr_info_t;

  // Beat as the cell stage needs it
  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    lane_t      eop_lane;
    beat_data_t data;
  } stage_beat_t;

  // Per-TLP state of the cell stage
  typedef struct packed {
    logic        four_dw;
    cell_idx_t   target;
    logic        malformed;
    logic        overflow;
    logic        poisoned;
    logic        unsupported;
    logic        unexpected;
    logic        acs_violation;
    logic        digest;
    vc_id_t      vc;
    tlp_class_e  cls;
    len_credit_t data_credits;
    logic [HDR_LOG_DWS-1:0][DW_BITS-1:0] hdr;
  } tlp_state_t;

  // ==========================================================================
  // Header decode
  // ==========================================================================
  function automatic logic fmt_type_legal(input logic [2:0] fmt, input logic [4:0] tlp_type);
    logic legal;
    legal = 1'b0;
    if (fmt[2]) begin
      legal = 1'b0;
    end else if (type_is_msg(tlp_type)) begin
      legal = fmt_is_4dw(fmt);
    end else begin
      case (tlp_type)
        TYPE_MEM:    legal = 1'b1;
        TYPE_MEM_LK: legal = !fmt_has_data(fmt);
        TYPE_IO,
        TYPE_CFG0,
        TYPE_CFG1,
        TYPE_CPL,
        TYPE_CPL_LK: legal = !fmt_is_4dw(fmt);
        TYPE_FETCHADD,
        TYPE_SWAP,
        TYPE_CAS:    legal = fmt_has_data(fmt);
        default:     legal = 1'b0;
      endcase
    end
    return legal;
  endfunction

  // A prefixed TLP is charged as the TLP behind its prefixes. Up to four
  // prefixes are skipped, the most that fit ahead of a header in the entry.
  function automatic hdr_dw0_t behind_prefixes(input entry_dws_t dws);
    hdr_dw0_t hdr;
    hdr_dw0_t lane_dw0;
    hdr = hdr_dw0_t'(dws[ENTRY_DWS-1]);
    for (int lane = ENTRY_DWS - 2; lane >= 0; lane--) begin
      lane_dw0 = hdr_dw0_t'(dws[lane]);
      if (lane_dw0.fmt != FMT_PREFIX) begin
        hdr = lane_dw0;
      end
    end
    return hdr;
  endfunction

  function automatic route_kind_e route_kind(input logic [4:0] tlp_type, input logic [7:0] msg_code);
    route_kind_e kind;
    if (type_is_msg(tlp_type)) begin
      case (tlp_type[2:0])
        MSG_ROUTE_RC: begin
          if (msg_code == MSG_CODE_ERR_COR || msg_code == MSG_CODE_ERR_NONFATAL
              || msg_code == MSG_CODE_ERR_FATAL) begin
            kind = ROUTE_LOCAL;
          end else begin
            kind = ROUTE_UP;
          end
        end
        MSG_ROUTE_ADDR:   kind = ROUTE_ADDR;
        MSG_ROUTE_ID:     kind = ROUTE_ID;
        MSG_ROUTE_BCAST:  kind = ROUTE_BCAST;
        MSG_ROUTE_GATHER: kind = (PORT_ID == UPSTREAM_PORT) ? ROUTE_UNSUPP : ROUTE_LOCAL;
        default:          kind = ROUTE_LOCAL;
      endcase
    end else if (tlp_type == TYPE_MEM || tlp_type == TYPE_MEM_LK) begin
      kind = ROUTE_ADDR;
    end else if (type_is_cpl(tlp_type)) begin
      kind = ROUTE_ID;
    end else if (tlp_type == TYPE_CFG0) begin
      kind = ROUTE_CFG0;
    end else if (tlp_type == TYPE_CFG1) begin
      kind = ROUTE_CFG1;
    end else begin
      kind = ROUTE_UNSUPP;
    end
    return kind;
  endfunction

  // ==========================================================================
  // Stage 1: header decode on the DLL's registered beat
  // ==========================================================================
  // The ingress TC map is read from the table that route_i holds in the next
  // cycle, which is the one the route lookup compares against. Every check of
  // a TLP then sees the registers of one cycle.
  logic       sop1;
  hdr_info_t  info1;
  dw_count_t  expected1;
  route_req_t route_req;

  // Header fields that no check reads are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    hdr_dw0_t           dw0;
    hdr_dw0_t           tlp_dw0;
    logic               prefixed;
    logic [DW_BITS-1:0] dw1;
    logic [DW_BITS-1:0] dw2;
    logic [DW_BITS-1:0] dw3;
    logic [10:0]        length_dw;
    logic [10:0]        pay_full;
    logic [10:0]        credit_dw;
    logic               vc1;
    logic               mapped;
    logic               tc_zero_only;

    sop1 = tlp_i.valid && tlp_i.sop;
    dw0  = hdr_dw0_t'(tlp_i.data[1]);
    dw1  = tlp_i.data[2];
    dw2  = tlp_i.data[3];
    dw3  = tlp_i.data[4];

    info1     = '0;
    info1.dws = {tlp_i.data[5], dw3, dw2, dw1, tlp_i.data[1]};

    // A prefixed TLP is malformed and discarded at its header. Its Fmt gives
    // it no payload, and its TD bit is prefix content, not a digest.
    prefixed = dw0.fmt == FMT_PREFIX;

    // Credits, VC and TC checks from the header behind any prefix, and data
    // credits from its Length field, whatever payload follows
    tlp_dw0   = behind_prefixes(info1.dws);
    credit_dw = (tlp_dw0.length == '0) ? 11'd1024 : {1'b0, tlp_dw0.length};
    credit_dw = fmt_has_data(tlp_dw0.fmt) ? credit_dw : '0;

    length_dw    = (dw0.length == '0) ? 11'd1024 : {1'b0, dw0.length};
    pay_full     = fmt_has_data(dw0.fmt) ? length_dw : '0;
    vc1          = next_route_i.vc1_enable && next_route_i.vc1_tc_map[tlp_dw0.tc];
    mapped       = vc1 || next_route_i.vc0_tc_map[tlp_dw0.tc];
    tc_zero_only = tlp_dw0.tlp_type == TYPE_IO || tlp_dw0.tlp_type == TYPE_CFG0
                || tlp_dw0.tlp_type == TYPE_CFG1;

    info1.prefixed     = prefixed;
    info1.four_dw      = fmt_is_4dw(dw0.fmt);
    info1.has_data     = fmt_has_data(dw0.fmt);
    info1.digest       = dw0.td && !prefixed;
    info1.too_long     = pay_full > 11'(MAX_PAYLOAD_DW);
    info1.pay_dw       = pay_dw_t'(pay_full);
    info1.format_bad   = !fmt_type_legal(dw0.fmt, dw0.tlp_type);
    info1.tc_bad       = !mapped || (tc_zero_only && tlp_dw0.tc != '0);
    info1.vc           = vc_id_t'(vc1);
    info1.cls          = tlp_class(tlp_dw0.fmt, tlp_dw0.tlp_type);
    info1.data_credits = len_credit_t'((12'(credit_dw) + 12'd3) >> 2);
    info1.order_id     = dw1[31:16];

    expected1 = dw_count_t'(pay_full) + (fmt_is_4dw(dw0.fmt) ? 12'd6 : 12'd5)
              + dw_count_t'(info1.digest);

    // A prefixed TLP asks for no route, so it is never converted
    route_req              = '0;
    route_req.valid        = sop1;
    route_req.kind         = prefixed ? ROUTE_UNSUPP : route_kind(dw0.tlp_type, dw1[7:0]);
    route_req.addr         = fmt_is_4dw(dw0.fmt) ? {dw2, dw3[31:2], 2'b00} : {32'h0, dw2[31:2], 2'b00};
    route_req.bus          = dw2[31:24];
    route_req.device_num   = dw2[23:19];
    route_req.function_num = dw2[18:16];
    route_req.source_bus   = dw1[31:24];
    route_req.memory       = dw0.tlp_type == TYPE_MEM || dw0.tlp_type == TYPE_MEM_LK;
    route_req.completion   = type_is_cpl(dw0.tlp_type);
    route_req.translated   = dw0.at != '0
                          && (dw0.tlp_type == TYPE_MEM || dw0.tlp_type == TYPE_MEM_LK
                              || dw0.tlp_type == TYPE_FETCHADD || dw0.tlp_type == TYPE_SWAP
                              || dw0.tlp_type == TYPE_CAS);
    route_req.relaxed      = dw0.ro;
    route_req.tc           = dw0.tc;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Route lookup, answers in stage 3
  // ==========================================================================
  route_rsp_t route_rsp;

  gsw_tl_route #(
    .PORT_ID(PORT_ID)
  ) u_route (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .route_i(route_i),
    .req_i  (route_req),
    .rsp_o  (route_rsp)
  );

  // ==========================================================================
  // Stage 2: credit charge and length check
  // ==========================================================================
  tlp_beat_t  beat2_q;
  hdr_info_t  info2_q;
  dw_count_t  expected2_q;
  fc_charge_t charge_q;
  beat_idx_t  beat_count_q;
  dw_count_t  expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat2_q     <= '0;
      info2_q     <= '0;
      expected2_q <= '0;
      charge_q    <= '0;
    end else begin
      beat2_q               <= tlp_i;
      charge_q.valid        <= sop1;
      charge_q.vc           <= info1.vc;
      charge_q.cls          <= info1.cls;
      charge_q.data_credits <= info1.data_credits;
      if (sop1) begin
        info2_q     <= info1;
        expected2_q <= expected1;
      end
    end
  end

  assign charge_o = charge_q;

  logic      sop2;
  beat_idx_t beat_idx2;
  dw_count_t expected2;
  dw_count_t received_dw2;
  logic      length_bad2;

  always_comb begin
    sop2         = beat2_q.valid && beat2_q.sop;
    expected2    = sop2 ? expected2_q : expected_q;
    if (sop2) begin
      beat_idx2 = '0;
    end else if (beat_count_q == '1) begin
      beat_idx2 = beat_count_q;
    end else begin
      beat_idx2 = beat_count_q + 1'b1;
    end
    received_dw2 = {1'b0, beat_idx2, 3'b000} + dw_count_t'(beat2_q.eop_lane) + 1'b1;
    length_bad2  = beat2_q.valid && beat2_q.eop && received_dw2 != expected2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
      expected_q   <= '0;
    end else if (beat2_q.valid) begin
      beat_count_q <= beat_idx2;
      expected_q   <= expected2;
    end
  end

  // ==========================================================================
  // Stage 3: descriptor and cell realignment
  // ==========================================================================
  stage_beat_t beat3_q;
  hdr_info_t  info3_q;
  beat_idx_t  beat_idx3_q;
  logic       length_bad3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat3_q       <= '0;
      info3_q       <= '0;
      beat_idx3_q   <= '0;
      length_bad3_q <= 1'b0;
    end else begin
      beat3_q.valid <= beat2_q.valid;
      beat3_q.sop   <= beat2_q.sop;
      beat3_q.eop      <= beat2_q.eop;
      beat3_q.eop_lane <= beat2_q.eop_lane;
      beat3_q.data     <= beat2_q.data;
      beat_idx3_q   <= beat_idx2;
      length_bad3_q <= length_bad2;
      if (sop2) begin
        info3_q <= info2_q;
      end
    end
  end

  logic       sop3;
  logic       eop3;
  logic       malformed_hdr;
  logic       drop_early;
  dest_id_t   dest;
  logic       inline_data;
  tlp_desc_t  desc;
  tlp_state_t start_state;
  tlp_state_t tlp_q;
  tlp_state_t tlp_cur;

  assign sop3 = beat3_q.valid && beat3_q.sop;
  assign eop3 = beat3_q.valid && beat3_q.eop;

  // Descriptor from the first beat
  always_comb begin
    hdr_dw0_t dw0;

    malformed_hdr = info3_q.format_bad || info3_q.too_long || info3_q.tc_bad
                 || !route_rsp.egr_mapped;
    drop_early    = malformed_hdr || overflow_i;
    dest          = drop_early ? dest_id_t'(INTERNAL_DEST) : route_rsp.dest;
    inline_data   = !drop_early && dest == dest_id_t'(INTERNAL_DEST) && info3_q.pay_dw == pay_dw_t'(1);

    // Type 1 to Type 0
    dw0 = hdr_dw0_t'(info3_q.dws[0]);
    if (route_rsp.convert) begin
      dw0.tlp_type = TYPE_CFG0;
    end

    // A prefixed TLP keeps the DWs received, in its descriptor and in its
    // Header Log, and carries no ordering or poison attribute.
    desc         = '0;
    desc.dws     = info3_q.dws;
    desc.dws[0]  = dword_t'(dw0);
    if (!info3_q.prefixed && !info3_q.four_dw) begin
      desc.dws[4] = '0;
    end
    if (!info3_q.prefixed && !info3_q.has_data && !info3_q.digest) begin
      desc.dws[info3_q.four_dw ? 4 : 3] = '0;
    end
    desc.dest         = dest;
    desc.vc           = info3_q.vc;
    desc.egr_vc       = (dest == dest_id_t'(INTERNAL_DEST)) ? '0 : route_rsp.egr_vc;
    desc.cls          = info3_q.cls;
    desc.pay_dw       = drop_early ? '0 : info3_q.pay_dw;
    // A TLP discarded here stores no data and its Length can exceed the
    // descriptor's credit field, so its data credits are returned by the
    // port and the core returns only its header credit.
    desc.data_credits = drop_early ? '0 : tlp_credit_t'(info3_q.data_credits);
    desc.inline_data  = inline_data;
    desc.acs_abort    = !drop_early && route_rsp.acs_violation;
    desc.unsupported  = route_rsp.unsupported;
    if (!info3_q.prefixed) begin
      desc.relaxed    = dw0.ro;
      desc.id_ordered = dw0.ido;
      desc.order_id   = info3_q.order_id;
      desc.poisoned   = dw0.ep;
    end

    start_state               = '0;
    start_state.four_dw       = info3_q.four_dw;
    start_state.target        = (drop_early || inline_data) ? '0
                              : cell_idx_t'((9'(info3_q.pay_dw) + 9'd7) >> 3);
    start_state.malformed     = malformed_hdr;
    start_state.overflow      = overflow_i;
    start_state.poisoned      = desc.poisoned;
    start_state.unsupported   = route_rsp.unsupported;
    start_state.unexpected    = route_rsp.unexpected;
    start_state.acs_violation = route_rsp.acs_violation;
    start_state.digest        = !drop_early && !inline_data && info3_q.has_data && info3_q.digest;
    start_state.vc            = info3_q.vc;
    start_state.cls           = info3_q.cls;
    start_state.data_credits  = info3_q.data_credits;
    start_state.hdr           = info3_q.dws[HDR_LOG_DWS-1:0];
    if (!info3_q.prefixed && !info3_q.four_dw) begin
      start_state.hdr[3] = '0;
    end

    // A TLP that ends within its first four DWs logs zero for the DWs it
    // lacks, not its LCRC or the DLLPs after it.
    for (int index = 0; index < HDR_LOG_DWS; index++) begin
      if (beat3_q.eop && {1'b0, beat3_q.eop_lane} <= 4'(index + 1)) begin
        start_state.hdr[index] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlp_q <= '0;
    end else if (sop3) begin
      tlp_q <= start_state;
    end
  end

  assign tlp_cur = sop3 ? start_state : tlp_q;

  // Payload DW k goes to cell k/8, lane k%8
  function automatic beat_data_t realign(input beat_data_t upper, input beat_data_t lower,
                                         input logic four_dw);
    logic [2*LANES-1:0][DW_BITS-1:0] joined;
    joined[LANES-1:0]       = upper;
    joined[2*LANES-1:LANES] = lower;
    joined = four_dw ? joined >> (5 * DW_BITS) : joined >> (4 * DW_BITS);
    return joined[LANES-1:0];
  endfunction

  beat_data_t prev_data_q;
  ing_cell_t  body_cell;
  ing_cell_t  tail_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_data_q <= '0;
    end else if (beat3_q.valid) begin
      prev_data_q <= beat3_q.data;
    end
  end

  always_comb begin
    body_cell       = '0;
    body_cell.valid = beat3_q.valid && !beat3_q.sop
                   && beat_idx3_q <= beat_idx_t'(tlp_cur.target);
    body_cell.data  = realign(prev_data_q, beat3_q.data, tlp_cur.four_dw);
    body_cell.first = beat_idx3_q == beat_idx_t'(1);

    tail_cell       = '0;
    tail_cell.valid = eop3 && beat_idx3_q < beat_idx_t'(tlp_cur.target);
    tail_cell.data  = realign(beat3_q.data, '0, tlp_cur.four_dw);
    tail_cell.first = beat_idx3_q == '0;
    tail_cell.last  = 1'b1;

    body_cell.last  = beat_idx3_q == beat_idx_t'(tlp_cur.target) || (eop3 && !tail_cell.valid);
  end

  // An end beat with two cells leaves its tail for the next cycle
  ing_cell_t hold_q;
  rx_tag_t      hold_tag_q;
  logic      hold_defer_q;
  ing_cell_t cell_out;
  rx_tag_t      cell_out_tag;
  logic      cell_out_defer;
  ing_cell_t hold_d;
  rx_tag_t      tag_q;
  rx_tag_t      tag_cur;

  assign tag_cur = sop3 ? tag_q + 1'b1 : tag_q;

  always_comb begin
    cell_out       = '0;
    cell_out_tag   = tag_cur;
    cell_out_defer = tlp_cur.digest;
    hold_d         = '0;
    if (hold_q.valid) begin
      cell_out       = hold_q;
      cell_out_tag   = hold_tag_q;
      cell_out_defer = hold_defer_q;
      hold_d         = body_cell.valid ? body_cell : tail_cell;
    end else if (body_cell.valid) begin
      cell_out = body_cell;
      hold_d   = tail_cell;
    end else begin
      cell_out = tail_cell;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= '0;
      hold_tag_q   <= '0;
      hold_defer_q <= 1'b0;
      tag_q        <= '0;
    end else begin
      hold_q       <= hold_d;
      hold_tag_q   <= tag_cur;
      hold_defer_q <= tlp_cur.digest;
      tag_q        <= tag_cur;
    end
  end

  // Digest of a TLP with data, the DW in front of the LCRC
  dword_t    digest;
  tlp_desc_t held_desc_q;
  tlp_desc_t held_desc;
  tlp_desc_t digest_desc;
  logic      desc_push;

  always_comb begin
    if (beat3_q.eop_lane == '0) begin
      digest = prev_data_q[LANES-1];
    end else begin
      digest = beat3_q.data[beat3_q.eop_lane - 1'b1];
    end
    held_desc   = sop3 ? desc : held_desc_q;
    digest_desc = held_desc;
    digest_desc.dws[tlp_cur.four_dw ? 4 : 3] = digest;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_desc_q <= '0;
    end else if (sop3 && start_state.digest) begin
      held_desc_q <= desc;
    end
  end

  assign desc_push = (sop3 && !start_state.digest) || (eop3 && tlp_cur.digest);

  // ==========================================================================
  // Order towards the core and end status
  // ==========================================================================
  rx_result_t   result_in;
  tlp_desc_t    desc_out;
  logic         desc_no_cells;
  content_dws_t lcrc_position;
  content_dws_t content_dws;

  // Content of the TLP at its end, every DW between the sequence number and
  // the LCRC. The beat index stops at 255, so a TLP of more than 256 beats,
  // which is always malformed, counts as if it ended in its 256th beat.
  assign lcrc_position = {beat_idx3_q, beat3_q.eop_lane};
  assign content_dws   = (lcrc_position == '0) ? '0 : lcrc_position - 1'b1;

  always_comb begin
    desc_out      = tlp_cur.digest ? digest_desc : desc;
    desc_no_cells = tlp_cur.target == '0;

    result_in               = '0;
    result_in.malformed     = tlp_cur.malformed || length_bad3_q;
    result_in.overflow      = tlp_cur.overflow;
    result_in.poisoned      = tlp_cur.poisoned;
    result_in.unsupported   = tlp_cur.unsupported;
    result_in.unexpected    = tlp_cur.unexpected;
    result_in.acs_violation = tlp_cur.acs_violation;
    result_in.early_drop    = tlp_cur.malformed;
    result_in.vc            = tlp_cur.vc;
    result_in.cls           = tlp_cur.cls;
    result_in.data_credits  = tlp_cur.data_credits;
    result_in.hdr           = tlp_cur.hdr;
    result_in.content_dws   = content_dws;
  end

  gsw_tl_rx_out u_out (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cell_i         (cell_out),
    .cell_tag_i     (cell_out_tag),
    .cell_defer_i   (cell_out_defer),
    .desc_push_i    (desc_push),
    .desc_i         (desc_out),
    .desc_tag_i     (tag_cur),
    .desc_defer_i   (tlp_cur.digest),
    .desc_no_cells_i(desc_no_cells),
    .result_push_i  (eop3),
    .result_i       (result_in),
    .verdict_i      (verdict_i),
    .release_i      (release_i),
    .release_o      (release_o),
    .ing_cell_o     (ing_cell_o),
    .ing_desc_o     (ing_desc_o),
    .ing_end_o      (ing_end_o),
    .received_o     (received_o),
    .err_o          (err_o),
    .tlp_rx_o       (tlp_rx_o),
    .bytes_rx_o     (bytes_rx_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic     in_tlp_q;
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_dw0_t dw0_2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dw0_2 = behind_prefixes(info2_q.dws);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tlp_q <= 1'b0;
    end else if (tlp_i.valid) begin
      in_tlp_q <= !tlp_i.eop;
    end
  end

  `GSW_ASSERT(rx_sop_outside_tlp, tlp_i.valid && tlp_i.sop |-> !in_tlp_q)
  `GSW_ASSERT(rx_body_inside_tlp, tlp_i.valid && !tlp_i.sop |-> in_tlp_q)
  `GSW_ASSERT(rx_route_aligned, route_rsp.valid == sop3)
  `GSW_ASSERT(rx_vc_on_lookup_table,
              sop2 |-> info2_q.vc == vc_id_t'(route_i[PORT_ID].vc1_enable
                                              && route_i[PORT_ID].vc1_tc_map[dw0_2.tc]))
  `GSW_ASSERT(rx_credits_fit_field, sop2 |-> info2_q.data_credits <= len_credit_t'(1024 / 4))
  `GSW_ASSERT(rx_stored_credits_fit,
              sop3 && !drop_early |-> info3_q.data_credits <= len_credit_t'(MAX_DATA_CREDITS))
  `GSW_ASSERT(rx_desc_unsupported, desc_push |-> desc_out.unsupported == tlp_cur.unsupported)
  `GSW_ASSERT(rx_prefix_discarded,
              sop3 && info3_q.prefixed |-> malformed_hdr && !route_rsp.convert && !start_state.digest)
  `GSW_ASSERT(rx_hold_no_overflow, !(hold_q.valid && body_cell.valid && tail_cell.valid))
  `GSW_ASSERT(rx_nullify_at_end, beat2_q.valid && beat2_q.nullify |-> beat2_q.eop)
  `GSW_COVER(rx_cell_held, hold_q.valid)

`ifndef SYNTHESIS
  // Content DWs beat by beat, against the count taken at the end
  logic [15:0] seen_dws_q;
  logic [15:0] beat_dws;
  logic [15:0] total_dws;

  always_comb begin
    logic [3:0] lane_end;
    logic [3:0] lane_first;
    lane_end   = beat3_q.eop ? {1'b0, beat3_q.eop_lane} : 4'd8;
    lane_first = beat3_q.sop ? 4'd1 : 4'd0;
    beat_dws   = (lane_end > lane_first) ? 16'(lane_end - lane_first) : '0;
    total_dws  = (beat3_q.sop ? '0 : seen_dws_q) + beat_dws;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_dws_q <= '0;
    end else if (beat3_q.valid) begin
      seen_dws_q <= beat3_q.eop ? '0 : total_dws;
    end
  end

  `GSW_ASSERT(rx_content_counted, eop3 && beat_idx3_q != '1 |-> 16'(content_dws) == total_dws)
`endif

endmodule

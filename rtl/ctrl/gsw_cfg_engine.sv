// ============================================================================
// gsw_cfg_engine.sv : internal completer and message handling
// ============================================================================

`include "gsw_assert.svh"

module gsw_cfg_engine
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Requests from the buffer slice
  input  int_rx_t                               int_rx_i,
  output logic                                  int_rx_ready_o,

  // Bus numbers
  input  route_table_t                          route_i,

  // Configuration space of the bridges
  output cfg_addr_t                             cfg_rd_addr_o,
  input  logic [NUM_PORTS-1:0][31:0]            cfg_rd_data_i,
  output cfg_wr_t [NUM_PORTS-1:0]               cfg_wr_o,

  // Completions and broadcast copies to the internal TLP source
  output logic [NUM_PORTS-1:0]                  push_o,
  output tlp_desc_t                             push_desc_o,
  output logic                                  push_barrier_valid_o,
  output order_cnt_t [NUM_PORTS-1:0]            push_barrier_o,
  input  logic [NUM_PORTS-1:0]                  push_full_i,
  input  logic [NUM_PORTS-1:0]                  push_active_i,

  // Messages for the error, interrupt and containment units
  output err_msg_t                              err_msg_o,
  output intx_msg_t                             intx_msg_o,
  output msg_ur_t                               msg_ur_o,
  input  port_status_t [NUM_PORTS-1:0]          port_status_i,
  input  logic [NUM_PORTS-1:0]                  cpl_abort_i,
  output msg_req_t                              pme_req_o,
  input  logic                                  pme_ready_i,

  // Events for the counters
  output int_event_t                            event_o
);

  localparam int unsigned NUM_INTERNAL_DEVICES = NUM_DS_PORTS;

  localparam logic [NUM_PORTS-1:0] DS_MASK = ~(NUM_PORTS'(1) << UPSTREAM_PORT);

  // Message codes
  localparam logic [7:0] CODE_UNLOCK          = 8'h00;
  localparam logic [7:0] CODE_PME_TURN_OFF    = 8'h19;
  localparam logic [7:0] CODE_PME_TO_ACK      = 8'h1B;
  localparam logic [7:0] CODE_ERR_COR         = 8'h30;
  localparam logic [7:0] CODE_ERR_NONFATAL    = 8'h31;
  localparam logic [7:0] CODE_ERR_FATAL       = 8'h33;
  localparam logic [7:0] CODE_SLOT_POWER      = 8'h50;
  localparam logic [7:0] CODE_VENDOR_TYPE0    = 8'h7E;
  localparam logic [7:0] CODE_VENDOR_TYPE1    = 8'h7F;
  localparam logic [4:0] CODE_INTX_PREFIX     = 5'b00100;

  localparam logic [4:0] TYPE_MSG_GATHER      = {TYPE_MSG_PREFIX, MSG_ROUTE_GATHER};

  // --------------------------------------------------------------------------
  // Request stage
  // --------------------------------------------------------------------------
  logic        s1_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The descriptor is held whole, the completer reads only its header fields.
  tlp_desc_t   s1_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  port_id_t    s1_src_q;
  int_reason_e s1_reason_q;
  order_cnt_t [NUM_PORTS-1:0] s1_barrier_q;

  logic        s1_fire;
  logic        s2_valid_q;
  logic        s2_ready;
  logic        s2_accept;

  logic        alive_q;

  assign s2_ready       = !s2_valid_q || s2_accept;
  assign s1_fire        = s1_valid_q && s2_ready;
  assign int_rx_ready_o = alive_q && (!s1_valid_q || s2_ready);

  // No request is taken in the cycle in which reset is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (int_rx_ready_o) begin
      s1_valid_q <= int_rx_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (int_rx_i.valid && int_rx_ready_o) begin
      s1_desc_q    <= int_rx_i.desc;
      s1_src_q     <= int_rx_i.src;
      s1_reason_q  <= int_rx_i.reason;
      s1_barrier_q <= int_rx_i.bcast_barrier;
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Header views, only some of their fields matter here
  hdr_dw0_t dw0;
  req_dw1_t dw1;
  cfg_dw2_t cfg_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] msg_code;
  logic [2:0] msg_route;

  assign dw0       = hdr_dw0_t'(s1_desc_q.dws[0]);
  assign dw1       = req_dw1_t'(s1_desc_q.dws[1]);
  assign cfg_dw2   = cfg_dw2_t'(s1_desc_q.dws[2]);
  assign msg_code  = s1_desc_q.dws[1][7:0];
  assign msg_route = dw0.tlp_type[2:0];

  logic is_request;
  logic is_nonposted;
  logic is_posted;
  logic is_completion;
  logic is_msg;
  logic is_cfg;
  logic is_cfg0;
  logic is_cfg1;
  logic is_write;
  logic is_poisoned;
  logic from_upstream;

  assign is_request    = s1_reason_q == INT_REQUEST;
  assign is_nonposted  = s1_desc_q.cls == CLASS_NP;
  assign is_posted     = s1_desc_q.cls == CLASS_P;
  assign is_completion = s1_desc_q.cls == CLASS_CPL;
  assign is_msg        = type_is_msg(dw0.tlp_type);
  assign is_cfg0       = dw0.tlp_type == TYPE_CFG0;
  assign is_cfg1       = dw0.tlp_type == TYPE_CFG1;
  assign is_cfg        = is_cfg0 || is_cfg1;
  assign is_write      = fmt_has_data(dw0.fmt);
  assign is_poisoned   = dw0.ep || s1_desc_q.poisoned;
  assign from_upstream = s1_src_q == port_id_t'(UPSTREAM_PORT);

  // Configuration target
  logic [7:0] internal_bus;
  logic       internal_bus_valid;
  logic       on_internal_bus;
  logic       cfg_access;
  logic       hit_upstream;
  logic       hit_internal;
  logic       cfg_hit;
  port_id_t   target;

  // The internal bus is claimed on the same terms as routing uses, so that a
  // request that routing logged as unsupported is never served here.
  assign internal_bus       = route_i[UPSTREAM_PORT].sec_bus;
  assign internal_bus_valid = route_i[UPSTREAM_PORT].sec_bus > route_i[UPSTREAM_PORT].pri_bus;
  assign on_internal_bus    = internal_bus_valid && cfg_dw2.bus == internal_bus;

  // A poisoned configuration write is not applied and completes with UR
  assign cfg_access   = is_request && is_cfg && from_upstream && !s1_desc_q.acs_abort
                        && cfg_dw2.function_num == 3'd0 && !(is_write && is_poisoned);
  assign hit_upstream = cfg_access && is_cfg0;
  assign hit_internal = cfg_access && is_cfg1 && on_internal_bus
                        && cfg_dw2.device < 5'(NUM_INTERNAL_DEVICES);
  assign cfg_hit      = hit_upstream || hit_internal;
  assign target       = hit_upstream ? port_id_t'(UPSTREAM_PORT) : port_id_t'(cfg_dw2.device + 5'd1);

  // --------------------------------------------------------------------------
  // Message classes
  // --------------------------------------------------------------------------
  logic msg_req;
  logic code_vendor;
  logic code_err;
  logic code_intx;
  logic tc_rule_broken;
  logic take_bcast;
  logic take_err;
  logic take_intx;
  logic take_pme_ack;
  logic take_other;
  logic take_drop;
  logic take_unsupported;

  // A message that broke an ACS rule at its ingress is a posted drop
  assign msg_req     = is_request && is_posted && is_msg && !s1_desc_q.acs_abort;
  assign code_vendor = msg_code == CODE_VENDOR_TYPE0 || msg_code == CODE_VENDOR_TYPE1;
  assign code_err    = msg_code == CODE_ERR_COR || msg_code == CODE_ERR_NONFATAL
                       || msg_code == CODE_ERR_FATAL;
  assign code_intx   = msg_code[7:3] == CODE_INTX_PREFIX;

  // Every message other than a vendor-defined one must use TC0. Broadcast
  // copies carry a VC0 barrier only, so vendor-defined broadcasts need TC0 too.
  assign tc_rule_broken = dw0.tc != 3'd0 && !(code_vendor && msg_route != MSG_ROUTE_BCAST);

  // Rows of the message table, first match wins
  always_comb begin
    take_bcast       = 1'b0;
    take_err         = 1'b0;
    take_intx        = 1'b0;
    take_pme_ack     = 1'b0;
    take_other       = 1'b0;
    take_drop        = 1'b0;
    take_unsupported = 1'b0;

    if (tc_rule_broken) begin
      take_drop = 1'b1;
    end else if (msg_route == MSG_ROUTE_BCAST && from_upstream && is_write) begin
      take_drop = 1'b1;
    end else if (msg_route == MSG_ROUTE_BCAST && from_upstream
                 && (msg_code == CODE_PME_TURN_OFF || msg_code == CODE_UNLOCK || code_vendor)) begin
      take_bcast = 1'b1;
    end else if (code_err && msg_route == MSG_ROUTE_RC && !from_upstream) begin
      take_err = 1'b1;
    end else if (code_intx && msg_route == MSG_ROUTE_LOCAL && !from_upstream) begin
      take_intx = 1'b1;
    end else if (msg_code == CODE_PME_TO_ACK && msg_route == MSG_ROUTE_GATHER
                 && !from_upstream) begin
      take_pme_ack = 1'b1;
    end else if (msg_code == CODE_SLOT_POWER && msg_route == MSG_ROUTE_LOCAL
                 && from_upstream) begin
      take_other = 1'b1;
    end else if (msg_code == CODE_VENDOR_TYPE1) begin
      take_other = 1'b1;
    end else begin
      take_unsupported = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Configuration access
  // --------------------------------------------------------------------------
  assign cfg_rd_addr_o = {cfg_dw2.ext_reg, cfg_dw2.reg_num};

  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      cfg_wr_o[b].valid = s1_fire && cfg_hit && is_write && target == port_id_t'(b);
      cfg_wr_o[b].addr  = {cfg_dw2.ext_reg, cfg_dw2.reg_num};
      cfg_wr_o[b].be    = dw1.first_be;
      cfg_wr_o[b].data  = swap_bytes(s1_desc_q.dws[3]);
    end
  end

  // --------------------------------------------------------------------------
  // Completion fields
  // --------------------------------------------------------------------------
  function automatic logic [15:0] bridge_id(input port_id_t bridge,
                                            input logic [7:0] upstream_bus,
                                            input logic [7:0] internal_bus_num);
    if (bridge == port_id_t'(UPSTREAM_PORT)) begin
      return {upstream_bus, 5'd0, 3'd0};
    end
    return {internal_bus_num, 5'(bridge - 3'd1), 3'd0};
  endfunction

  // Bytes left off by the first and last byte enables
  function automatic logic [1:0] first_skip(input logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  function automatic logic [1:0] last_skip(input logic [3:0] be);
    unique casez (be)
      4'b1???: return 2'd0;
      4'b01??: return 2'd1;
      4'b001?: return 2'd2;
      4'b0001: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [11:0] single_dw_bytes(input logic [3:0] be);
    unique casez (be)
      4'b1??1:                         return 12'd4;
      4'b01?1, 4'b1?10:                return 12'd3;
      4'b0011, 4'b0110, 4'b1100:       return 12'd2;
      default:                         return 12'd1;
    endcase
  endfunction

  logic        is_mem_read;
  logic        is_locked;
  logic [11:0] length_bytes;
  logic [11:0] read_bytes;
  logic [4:0]  addr_dw;
  logic [11:0] byte_count;
  logic [6:0]  lower_addr;
  logic [15:0] completer_id;
  logic        with_data;
  logic [2:0]  cpl_status;

  assign is_mem_read = dw0.tlp_type == TYPE_MEM || dw0.tlp_type == TYPE_MEM_LK;
  assign is_locked   = dw0.tlp_type == TYPE_MEM_LK;

  // A length field of 0 means 1024 DW, which the 12-bit byte count carries as 0
  assign length_bytes = {dw0.length, 2'b00};
  assign read_bytes   = (dw0.length == 10'd1)
                        ? single_dw_bytes(dw1.first_be)
                        : length_bytes - 12'(first_skip(dw1.first_be))
                          - 12'(last_skip(dw1.last_be));
  assign addr_dw      = fmt_is_4dw(dw0.fmt) ? s1_desc_q.dws[3][6:2] : s1_desc_q.dws[2][6:2];

  always_comb begin
    byte_count = 12'd4;
    lower_addr = '0;
    if (is_mem_read) begin
      byte_count = read_bytes;
      lower_addr = {addr_dw, first_skip(dw1.first_be)};
    end else if (dw0.tlp_type == TYPE_CAS) begin
      byte_count = 12'({dw0.length, 1'b0});
    end else if (type_is_atomic(dw0.tlp_type)) begin
      byte_count = length_bytes;
    end
  end

  // Completion status
  logic     flushed_dest;
  port_id_t flushed_port;
  logic     flushed_abort;

  assign flushed_dest  = s1_reason_q == INT_FLUSHED
                         && s1_desc_q.dest != dest_id_t'(INTERNAL_DEST);
  assign flushed_port  = s1_desc_q.dest[PORT_W-1:0];
  assign flushed_abort = flushed_dest && cpl_abort_i[flushed_port];

  always_comb begin
    if (s1_desc_q.acs_abort) begin
      cpl_status = CPL_CA;
    end else if (cfg_hit) begin
      cpl_status = CPL_SC;
    end else if (flushed_abort) begin
      cpl_status = CPL_CA;
    end else begin
      cpl_status = CPL_UR;
    end
  end

  assign completer_id = bridge_id(cfg_hit ? target : s1_src_q,
                                  route_i[UPSTREAM_PORT].pri_bus, internal_bus);
  assign with_data    = cfg_hit && !is_write;

  // VC of the TC at the port of the request
  logic cpl_vc1;

  assign cpl_vc1 = route_i[s1_src_q].vc1_enable && route_i[s1_src_q].vc1_tc_map[dw0.tc];

  tlp_desc_t cpl_desc;

  always_comb begin
    hdr_dw0_t cpl_dw0;
    cpl_dw1_t cpl_dw1;
    cpl_dw2_t cpl_dw2;

    cpl_dw0          = '0;
    cpl_dw0.fmt      = with_data ? FMT_3DW_DATA : FMT_3DW_NODATA;
    cpl_dw0.tlp_type = is_locked ? TYPE_CPL_LK : TYPE_CPL;
    cpl_dw0.t9       = dw0.t9;
    cpl_dw0.tc       = dw0.tc;
    cpl_dw0.t8       = dw0.t8;
    cpl_dw0.ido      = dw0.ido;
    cpl_dw0.ro       = dw0.ro;
    cpl_dw0.ns       = dw0.ns;
    cpl_dw0.length   = with_data ? 10'd1 : 10'd0;

    cpl_dw1.completer_id = completer_id;
    cpl_dw1.status       = cpl_status;
    cpl_dw1.bcm          = 1'b0;
    cpl_dw1.byte_count   = byte_count;

    cpl_dw2.requester_id = dw1.requester_id;
    cpl_dw2.tag          = dw1.tag;
    cpl_dw2.reserved     = 1'b0;
    cpl_dw2.lower_addr   = lower_addr;

    cpl_desc              = '0;
    cpl_desc.dws[0]       = cpl_dw0;
    cpl_desc.dws[1]       = cpl_dw1;
    cpl_desc.dws[2]       = cpl_dw2;
    cpl_desc.dws[3]       = with_data ? swap_bytes(cfg_rd_data_i[target]) : '0;
    cpl_desc.dest         = dest_id_t'(s1_src_q);
    cpl_desc.egr_vc       = vc_id_t'(cpl_vc1);
    cpl_desc.cls          = CLASS_CPL;
    cpl_desc.pay_dw       = pay_dw_t'(with_data);
    cpl_desc.data_credits = tlp_credit_t'(with_data);
    cpl_desc.inline_data  = with_data;
    cpl_desc.relaxed      = dw0.ro;
    cpl_desc.id_ordered   = dw0.ido;
    cpl_desc.order_id     = completer_id;
  end

  // Broadcast copy, header as received and sent on VC0
  tlp_desc_t copy_desc;

  always_comb begin
    copy_desc              = '0;
    copy_desc.dws          = s1_desc_q.dws;
    copy_desc.cls          = CLASS_P;
    copy_desc.order_id     = dw1.requester_id;
    copy_desc.poisoned     = s1_desc_q.poisoned;
  end

  // --------------------------------------------------------------------------
  // Push stage
  // --------------------------------------------------------------------------
  logic                       s2_copy_q;
  logic                       s2_pme_q;
  port_id_t                   s2_port_q;
  tlp_desc_t                  s2_desc_q;
  order_cnt_t [NUM_PORTS-1:0] s2_barrier_q;
  logic [NUM_PORTS-1:0]       push_mask;
  logic [NUM_PORTS-1:0]       copy_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_copy_q  <= 1'b0;
      s2_pme_q   <= 1'b0;
      s2_port_q  <= '0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_fire && (is_nonposted || (msg_req && take_bcast));
      if (s1_fire) begin
        s2_copy_q <= !is_nonposted;
        s2_pme_q  <= !is_nonposted && msg_code == CODE_PME_TURN_OFF;
        s2_port_q <= s1_src_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_fire) begin
      s2_desc_q    <= is_nonposted ? cpl_desc : copy_desc;
      s2_barrier_q <= s1_barrier_q;
    end
  end

  // All copies of a message go in one cycle, once every queue has room
  always_comb begin
    if (s2_copy_q) begin
      push_mask = DS_MASK & push_active_i;
    end else begin
      push_mask = NUM_PORTS'(1) << s2_port_q;
    end
  end

  assign copy_skip = DS_MASK & ~push_active_i;
  assign s2_accept = s2_valid_q && (push_mask & push_full_i) == '0;

  assign push_o               = s2_accept ? push_mask : '0;
  assign push_desc_o          = s2_desc_q;
  assign push_barrier_valid_o = s2_copy_q;
  assign push_barrier_o       = s2_barrier_q;

  // --------------------------------------------------------------------------
  // Error and INTx messages
  // --------------------------------------------------------------------------
  err_msg_t  err_msg_q;
  intx_msg_t intx_msg_q;
  err_sev_e  severity;

  always_comb begin
    unique case (msg_code)
      CODE_ERR_FATAL:    severity = SEV_FATAL;
      CODE_ERR_NONFATAL: severity = SEV_NONFATAL;
      default:           severity = SEV_COR;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_msg_q  <= '0;
      intx_msg_q <= '0;
    end else begin
      err_msg_q.valid        <= s1_fire && msg_req && take_err;
      err_msg_q.src          <= s1_src_q;
      err_msg_q.severity     <= severity;
      err_msg_q.requester_id <= dw1.requester_id;
      intx_msg_q.valid       <= s1_fire && msg_req && take_intx;
      intx_msg_q.src         <= s1_src_q;
      intx_msg_q.wire_num    <= msg_code[1:0];
      intx_msg_q.level       <= !msg_code[2];
    end
  end

  assign err_msg_o  = err_msg_q;
  assign intx_msg_o = intx_msg_q;

  // --------------------------------------------------------------------------
  // Unsupported Request of a refused message
  // --------------------------------------------------------------------------
  // A poisoned message has already been logged at its port as Poisoned TLP
  // Received, and one TLP is logged once, so it raises no second error here.
  logic             msg_ur_valid;
  logic             msg_ur_valid_q;
  port_id_t         msg_ur_src_q;
  logic [3:0][31:0] msg_ur_hdr_q;

  assign msg_ur_valid = s1_fire && msg_req && take_unsupported && !s1_desc_q.unsupported
                        && !is_poisoned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_ur_valid_q <= 1'b0;
      msg_ur_src_q   <= '0;
    end else begin
      msg_ur_valid_q <= msg_ur_valid;
      msg_ur_src_q   <= s1_src_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (msg_ur_valid) begin
      msg_ur_hdr_q <= s1_desc_q.dws[3:0];
    end
  end

  assign msg_ur_o.valid = msg_ur_valid_q;
  assign msg_ur_o.src   = msg_ur_src_q;
  assign msg_ur_o.hdr   = msg_ur_hdr_q;

  // --------------------------------------------------------------------------
  // PME_TO_Ack gathering
  // --------------------------------------------------------------------------
  logic                 gather_q;
  logic [NUM_PORTS-1:0] pme_wait_q;
  logic [NUM_PORTS-1:0] port_active;
  logic [NUM_PORTS-1:0] ack_seen;
  logic                 turn_off_sent;
  logic                 gather_done;
  logic                 pme_req_q;
  tlp_desc_t            pme_desc_q;
  tlp_desc_t            pme_desc;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_active[p] = port_status_i[p].dl_state == DL_ACTIVE;
    end
  end

  assign ack_seen      = (s1_fire && msg_req && take_pme_ack) ? NUM_PORTS'(1) << s1_src_q : '0;
  assign turn_off_sent = s2_accept && s2_copy_q && s2_pme_q;
  assign gather_done   = port_active[UPSTREAM_PORT] && !turn_off_sent && gather_q
                         && pme_wait_q == '0 && !pme_req_q;

  always_comb begin
    hdr_dw0_t ack_dw0;
    req_dw1_t ack_dw1;

    ack_dw0          = '0;
    ack_dw0.fmt      = FMT_4DW_NODATA;
    ack_dw0.tlp_type = TYPE_MSG_GATHER;

    ack_dw1              = '0;
    ack_dw1.requester_id = {route_i[UPSTREAM_PORT].pri_bus, 8'h00};
    ack_dw1.first_be     = CODE_PME_TO_ACK[3:0];
    ack_dw1.last_be      = CODE_PME_TO_ACK[7:4];

    pme_desc          = '0;
    pme_desc.dws[0]   = ack_dw0;
    pme_desc.dws[1]   = ack_dw1;
    pme_desc.dest     = dest_id_t'(UPSTREAM_PORT);
    pme_desc.cls      = CLASS_P;
    pme_desc.order_id = ack_dw1.requester_id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q   <= 1'b0;
      pme_wait_q <= '0;
      pme_req_q  <= 1'b0;
      pme_desc_q <= '0;
    end else begin
      if (!port_active[UPSTREAM_PORT]) begin
        gather_q   <= 1'b0;
        pme_wait_q <= '0;
      end else if (turn_off_sent) begin
        gather_q   <= 1'b1;
        pme_wait_q <= push_mask;
      end else begin
        pme_wait_q <= pme_wait_q & ~ack_seen & port_active;
        if (gather_done) begin
          gather_q <= 1'b0;
        end
      end

      if (pme_req_q && pme_ready_i) begin
        pme_req_q <= 1'b0;
      end else if (gather_done) begin
        pme_req_q  <= 1'b1;
        pme_desc_q <= pme_desc;
      end
    end
  end

  assign pme_req_o.valid = pme_req_q;
  assign pme_req_o.desc  = pme_desc_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic msg_counted;

  assign msg_counted = s1_fire && msg_req;

  always_comb begin
    event_o             = '0;
    event_o.cfg_cpl     = s1_fire && is_nonposted && cpl_status == CPL_SC;
    event_o.ur_cpl      = s1_fire && is_nonposted && cpl_status == CPL_UR;
    event_o.ca_cpl      = s1_fire && is_nonposted && cpl_status == CPL_CA;
    event_o.posted_drop = s1_fire && is_posted && !msg_req;
    event_o.cpl_drop    = s1_fire && is_completion;
    event_o.msg_bcast   = msg_counted && take_bcast;
    event_o.msg_intx    = msg_counted && take_intx;
    event_o.msg_err     = msg_counted && take_err;
    event_o.msg_other   = msg_counted && (take_other || take_pme_ack);
    event_o.msg_drop    = msg_counted && (take_drop || take_unsupported);
    event_o.bcast_skip  = (s2_accept && s2_copy_q) ? PORT_W'($countones(copy_skip)) : '0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Routing's verdict on a message where no register decides it
  logic verdict_fixed;
  logic verdict_refused;

  always_comb begin
    verdict_fixed   = 1'b1;
    verdict_refused = 1'b0;
    unique case (msg_route)
      MSG_ROUTE_RC:     verdict_refused = from_upstream && !code_err;
      MSG_ROUTE_ADDR:   verdict_refused = 1'b1;
      MSG_ROUTE_ID:     verdict_fixed   = 1'b0;
      MSG_ROUTE_BCAST:  verdict_refused = !from_upstream;
      MSG_ROUTE_GATHER: verdict_refused = from_upstream;
      default:          verdict_refused = 1'b0;
    endcase
  end

  `GSW_ASSERT_KNOWN(int_rx_valid_known, int_rx_i.valid)
  `GSW_ASSERT(int_rx_hold, int_rx_i.valid && !int_rx_ready_o |=>
              int_rx_i.valid && $stable(int_rx_i.desc) && $stable(int_rx_i.src)
              && $stable(int_rx_i.reason))
  `GSW_ASSERT(cfg_is_nonposted, !(s1_valid_q && is_request && is_cfg) || is_nonposted)
  `GSW_ASSERT(one_cfg_write, $onehot0({cfg_wr_o[7].valid, cfg_wr_o[6].valid, cfg_wr_o[5].valid,
                                       cfg_wr_o[4].valid, cfg_wr_o[3].valid, cfg_wr_o[2].valid,
                                       cfg_wr_o[1].valid, cfg_wr_o[0].valid}))
  `GSW_ASSERT(one_message_row, $onehot({take_bcast, take_err, take_intx, take_pme_ack,
                                        take_other, take_drop, take_unsupported}))
  `GSW_ASSERT_KNOWN(msg_ur_valid_known, msg_ur_o.valid)
  `GSW_ASSERT(msg_ur_is_message, msg_ur_o.valid |-> fmt_is_4dw(msg_ur_o.hdr[0][31:29])
                                 && type_is_msg(msg_ur_o.hdr[0][28:24]))
  `GSW_ASSERT(msg_ur_counted, msg_ur_o.valid |-> $past(event_o.msg_drop))
  `GSW_ASSERT(msg_verdict_carried, s1_valid_q && msg_req && verdict_fixed
                                   |-> s1_desc_q.unsupported == verdict_refused)
  `GSW_ASSERT(push_has_room, (push_o & push_full_i) == '0)
  `GSW_ASSERT(copy_downstream_only, !s2_copy_q || !push_o[UPSTREAM_PORT])
  `GSW_ASSERT(cpl_onehot, !s2_valid_q || s2_copy_q || $onehot(push_mask))
  `GSW_ASSERT(s2_hold, s2_valid_q && !s2_accept |=>
              s2_valid_q && $stable(s2_port_q) && $stable(s2_copy_q) && $stable(s2_desc_q))
  `GSW_ASSERT(pme_req_hold, pme_req_o.valid && !pme_ready_i |=>
              pme_req_o.valid && $stable(pme_req_o.desc))
  `GSW_ASSERT(wait_within_set, !gather_q || (pme_wait_q & ~DS_MASK) == '0)

  `GSW_COVER(cover_cfg_read, event_o.cfg_cpl && !is_write)
  `GSW_COVER(cover_cfg_write, event_o.cfg_cpl && is_write)
  `GSW_COVER(cover_ur, event_o.ur_cpl)
  `GSW_COVER(cover_ca_abort, event_o.ca_cpl && s1_desc_q.acs_abort)
  `GSW_COVER(cover_ca_flushed, event_o.ca_cpl && flushed_abort)
  `GSW_COVER(cover_queue_stall, s1_valid_q && !s2_ready)
  `GSW_COVER(cover_copy_stall, s2_valid_q && s2_copy_q && !s2_accept)
  `GSW_COVER(cover_copy_skip, event_o.bcast_skip != '0)
  `GSW_COVER(cover_second_turn_off, turn_off_sent && gather_q)
  `GSW_COVER(cover_pme_ack_up, pme_req_o.valid && pme_ready_i)
  `GSW_COVER(cover_back_to_back, s1_fire && int_rx_i.valid && int_rx_ready_o)
  `GSW_COVER(cover_msg_ur, msg_ur_valid)
  `GSW_COVER(cover_msg_ur_routed, msg_counted && take_unsupported && s1_desc_q.unsupported)

endmodule

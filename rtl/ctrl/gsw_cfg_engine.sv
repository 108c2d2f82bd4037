// ============================================================================
// gsw_cfg_engine.sv : internal completer
// ============================================================================

`include "gsw_assert.svh"

module gsw_cfg_engine
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Requests from the buffer slice
  /* verilator lint_off UNUSEDSIGNAL */
  // Broadcast barriers are used once broadcast forwarding is added.
  input  int_rx_t                       int_rx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          int_rx_ready_o,

  // Bus numbers
  input  route_table_t                  route_i,

  // Configuration space of the bridges
  output cfg_addr_t                     cfg_rd_addr_o,
  input  logic [NUM_PORTS-1:0][31:0]    cfg_rd_data_i,
  output cfg_wr_t [NUM_PORTS-1:0]       cfg_wr_o,

  // Completions to the internal TLP source
  output logic                          cpl_push_o,
  output port_id_t                      cpl_port_o,
  output tlp_desc_t                     cpl_desc_o,
  input  logic [NUM_PORTS-1:0]          cpl_full_i,

  // Messages for the error, interrupt and containment units
  output err_msg_t                      err_msg_o,
  output intx_msg_t                     intx_msg_o,
  input  port_status_t [NUM_PORTS-1:0]  port_status_i,
  input  logic [NUM_PORTS-1:0]          cpl_abort_i,
  output msg_req_t                      pme_req_o,
  input  logic                          pme_ready_i,

  // Events for the counters
  output int_event_t                    event_o
);

  assign err_msg_o  = '0;
  assign intx_msg_o = '0;
  assign pme_req_o  = '0;


  localparam int unsigned NUM_INTERNAL_DEVICES = NUM_DS_PORTS;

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

  logic        s1_fire;
  logic        s2_valid_q;
  port_id_t    s2_port_q;
  logic        s2_ready;

  logic        alive_q;

  assign s2_ready       = !s2_valid_q || !cpl_full_i[s2_port_q];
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
      s1_desc_q   <= int_rx_i.desc;
      s1_src_q    <= int_rx_i.src;
      s1_reason_q <= int_rx_i.reason;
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

  assign dw0      = hdr_dw0_t'(s1_desc_q.dws[0]);
  assign dw1      = req_dw1_t'(s1_desc_q.dws[1]);
  assign cfg_dw2  = cfg_dw2_t'(s1_desc_q.dws[2]);
  assign msg_code = s1_desc_q.dws[1][7:0];

  logic is_request;
  logic is_nonposted;
  logic is_posted;
  logic is_completion;
  logic is_msg;
  logic is_cfg;
  logic is_cfg0;
  logic is_write;
  logic is_poisoned;

  assign is_request    = s1_reason_q == INT_REQUEST;
  assign is_nonposted  = s1_desc_q.cls == CLASS_NP;
  assign is_posted     = s1_desc_q.cls == CLASS_P;
  assign is_completion = s1_desc_q.cls == CLASS_CPL;
  assign is_msg        = type_is_msg(dw0.tlp_type);
  assign is_cfg0       = dw0.tlp_type == TYPE_CFG0;
  assign is_cfg        = is_cfg0 || dw0.tlp_type == TYPE_CFG1;
  assign is_write      = fmt_has_data(dw0.fmt);
  assign is_poisoned   = dw0.ep || s1_desc_q.poisoned;

  // Configuration target
  logic [7:0] internal_bus;
  logic       internal_bus_valid;
  logic       on_internal_bus;
  logic       cfg_access;
  logic       hit_upstream;
  logic       hit_internal;
  logic       cfg_hit;
  port_id_t   target;

  assign internal_bus       = route_i[UPSTREAM_PORT].sec_bus;
  assign internal_bus_valid = route_i[UPSTREAM_PORT].sec_bus != route_i[UPSTREAM_PORT].pri_bus;
  assign on_internal_bus    = internal_bus_valid && cfg_dw2.bus == internal_bus;

  // A poisoned configuration write is not applied and completes with UR
  assign cfg_access   = is_request && is_cfg && s1_src_q == port_id_t'(UPSTREAM_PORT)
                        && cfg_dw2.function_num == 3'd0 && !(is_write && is_poisoned);
  assign hit_upstream = cfg_access && is_cfg0 && !on_internal_bus;
  assign hit_internal = cfg_access && on_internal_bus
                        && cfg_dw2.device < 5'(NUM_INTERNAL_DEVICES);
  assign cfg_hit      = hit_upstream || hit_internal;
  assign target       = hit_upstream ? port_id_t'(UPSTREAM_PORT) : port_id_t'(cfg_dw2.device + 5'd1);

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

  assign completer_id = bridge_id(cfg_hit ? target : s1_src_q,
                                  route_i[UPSTREAM_PORT].pri_bus, internal_bus);
  assign with_data    = cfg_hit && !is_write;
  assign cpl_status   = cfg_hit ? CPL_SC : CPL_UR;

  hdr_dw0_t cpl_dw0;
  cpl_dw1_t cpl_dw1;
  cpl_dw2_t cpl_dw2;

  always_comb begin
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
  end

  // --------------------------------------------------------------------------
  // Completion stage
  // --------------------------------------------------------------------------
  hdr_dw0_t    s2_dw0_q;
  cpl_dw1_t    s2_dw1_q;
  cpl_dw2_t    s2_dw2_q;
  logic        s2_data_q;
  logic [31:0] s2_rd_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_port_q  <= '0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_fire && is_nonposted;
      if (s1_fire) begin
        s2_port_q <= s1_src_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_fire) begin
      s2_dw0_q     <= cpl_dw0;
      s2_dw1_q     <= cpl_dw1;
      s2_dw2_q     <= cpl_dw2;
      s2_data_q    <= with_data;
      s2_rd_data_q <= cfg_rd_data_i[target];
    end
  end

  assign cpl_push_o = s2_valid_q && !cpl_full_i[s2_port_q];
  assign cpl_port_o = s2_port_q;

  always_comb begin
    cpl_desc_o              = '0;
    cpl_desc_o.dws[0]       = s2_dw0_q;
    cpl_desc_o.dws[1]       = s2_dw1_q;
    cpl_desc_o.dws[2]       = s2_dw2_q;
    cpl_desc_o.dws[3]       = s2_data_q ? swap_bytes(s2_rd_data_q) : '0;
    cpl_desc_o.dest         = dest_id_t'(s2_port_q);
    cpl_desc_o.vc           = '0;
    cpl_desc_o.egr_vc       = '0;
    cpl_desc_o.cls          = CLASS_CPL;
    cpl_desc_o.pay_dw       = pay_dw_t'(s2_data_q);
    cpl_desc_o.data_credits = tlp_credit_t'(s2_data_q);
    cpl_desc_o.inline_data  = s2_data_q;
    cpl_desc_o.relaxed      = s2_dw0_q.ro;
    cpl_desc_o.id_ordered   = s2_dw0_q.ido;
    cpl_desc_o.order_id     = s2_dw1_q.completer_id;
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic msg_counted;
  logic msg_bcast;
  logic msg_intx;
  logic msg_err;

  assign msg_counted = s1_fire && is_posted && is_msg && is_request;
  assign msg_bcast   = dw0.tlp_type[2:0] == MSG_ROUTE_BCAST;
  assign msg_intx    = msg_code[7:3] == 5'b00100;
  assign msg_err     = msg_code == 8'h30 || msg_code == 8'h31 || msg_code == 8'h33;

  always_comb begin
    event_o             = '0;
    event_o.cfg_cpl     = s1_fire && is_nonposted && cfg_hit;
    event_o.ur_cpl      = s1_fire && is_nonposted && !cfg_hit;
    event_o.posted_drop = s1_fire && is_posted && !(is_msg && is_request);
    event_o.cpl_drop    = s1_fire && is_completion;
    event_o.msg_bcast   = msg_counted && msg_bcast;
    event_o.msg_intx    = msg_counted && !msg_bcast && msg_intx;
    event_o.msg_err     = msg_counted && !msg_bcast && msg_err;
    event_o.msg_other   = msg_counted && !msg_bcast && !msg_intx && !msg_err;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(int_rx_valid_known, int_rx_i.valid)
  `GSW_ASSERT(int_rx_hold, int_rx_i.valid && !int_rx_ready_o |=>
              int_rx_i.valid && $stable(int_rx_i.desc) && $stable(int_rx_i.src)
              && $stable(int_rx_i.reason))
  `GSW_ASSERT(cfg_is_nonposted, !(s1_valid_q && is_request && is_cfg) || is_nonposted)
  `GSW_ASSERT(one_cfg_write, $onehot0({cfg_wr_o[7].valid, cfg_wr_o[6].valid, cfg_wr_o[5].valid,
                                       cfg_wr_o[4].valid, cfg_wr_o[3].valid, cfg_wr_o[2].valid,
                                       cfg_wr_o[1].valid, cfg_wr_o[0].valid}))
  `GSW_ASSERT(push_has_room, !cpl_push_o || !cpl_full_i[cpl_port_o])
  `GSW_ASSERT(s2_hold, s2_valid_q && !cpl_push_o |=> s2_valid_q && $stable(s2_port_q))

  `GSW_COVER(cover_cfg_read, event_o.cfg_cpl && !is_write)
  `GSW_COVER(cover_cfg_write, event_o.cfg_cpl && is_write)
  `GSW_COVER(cover_ur, event_o.ur_cpl)
  `GSW_COVER(cover_queue_stall, s1_valid_q && !s2_ready)
  `GSW_COVER(cover_back_to_back, s1_fire && int_rx_i.valid && int_rx_ready_o)

endmodule

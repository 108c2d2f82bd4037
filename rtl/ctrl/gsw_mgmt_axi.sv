// ============================================================================
// gsw_mgmt_axi.sv : AXI4-Lite management registers and counters
// ============================================================================

`include "gsw_assert.svh"

module gsw_mgmt_axi
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned AXI_ADDR_W = 16,
  parameter int unsigned DROP_W     = 6
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // AXI4-Lite slave
  input  logic                             s_axi_awvalid_i,
  output logic                             s_axi_awready_o,
  input  logic [AXI_ADDR_W-1:0]            s_axi_awaddr_i,
  input  logic                             s_axi_wvalid_i,
  output logic                             s_axi_wready_o,
  input  logic [31:0]                      s_axi_wdata_i,
  input  logic [3:0]                       s_axi_wstrb_i,
  output logic                             s_axi_bvalid_o,
  input  logic                             s_axi_bready_i,
  output logic [1:0]                       s_axi_bresp_o,
  input  logic                             s_axi_arvalid_i,
  output logic                             s_axi_arready_o,
  input  logic [AXI_ADDR_W-1:0]            s_axi_araddr_i,
  output logic                             s_axi_rvalid_o,
  input  logic                             s_axi_rready_i,
  output logic [31:0]                      s_axi_rdata_o,
  output logic [1:0]                       s_axi_rresp_o,

  // Configuration space window
  output cfg_wr_t [NUM_PORTS-1:0]          cfg_wr_o,
  output cfg_addr_t                        cfg_rd_addr_o,
  input  logic [NUM_PORTS-1:0][31:0]       cfg_rd_data_i,

  // Status
  input  port_status_t [NUM_PORTS-1:0]     port_status_i,
  input  logic [NUM_PORTS-1:0]             link_disable_i,
  input  logic [NUM_PORTS-1:0]             contained_i,
  input  logic [NUM_DS_PORTS-1:0]          slot_presence_i,
  input  logic [NUM_DS_PORTS-1:0]          slot_power_good_i,
  input  logic [NUM_DS_PORTS-1:0]          slot_power_fault_i,

  // Counter events
  input  port_count_t  [NUM_PORTS-1:0]     port_count_i,
  input  core_count_t  [NUM_PORTS-1:0]     core_count_i,
  input  int_event_t                       int_event_i,
  input  logic [DROP_W-1:0]                int_drop_i,
  input  logic [DROP_W-1:0]                int_copy_drop_i,
  input  logic [DROP_W-1:0]                int_up_drop_i,

  // Settings
  output logic [15:0]                      acknak_limit_o,
  output logic [15:0]                      replay_limit_o,
  output logic [15:0]                      updatefc_limit_o,
  output arb_cfg_t [NUM_PORTS-1:0]         arb_cfg_o
);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam int unsigned NUM_GLOBAL_WORDS = int'(REG_INT_COUNTER0) + NUM_INT_COUNTERS;

  if (AXI_ADDR_W != 16) begin : g_addr_width_check
    $error("gsw_mgmt_axi decodes a 16-bit address");
  end
  localparam int unsigned PORT_HOLE        = 7;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       global_hit;
    logic       port_hit;
    logic       cfg_hit;
    port_id_t   index;
    mgmt_word_t word;
    cfg_addr_t  cfg_addr;
  } decode_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Address bits 1:0 are ignored.
  function automatic decode_t decode(input logic [15:0] addr);
    decode_t result;
    result            = '0;
    result.word       = addr[7:2];
    result.cfg_addr   = addr[11:2];
    result.cfg_hit    = addr[15];
    result.global_hit = addr[15:8] == 8'h00;
    result.port_hit   = addr[15:11] == 5'b00010;
    result.index      = result.cfg_hit ? addr[14:12] : addr[10:8];
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic port_counter_hit(input mgmt_word_t word);
    return word >= REG_PORT_COUNTER0
           && word < REG_PORT_COUNTER0 + mgmt_word_t'(NUM_PORT_COUNTERS)
           && word != REG_PORT_COUNTER0 + mgmt_word_t'(PORT_HOLE);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The decision needs the region and word, not the bridge or port index.
  function automatic logic mapped(input decode_t dec);
    if (dec.cfg_hit) begin
      return 1'b1;
    end
    if (dec.global_hit) begin
      return dec.word < mgmt_word_t'(NUM_GLOBAL_WORDS);
    end
    if (dec.port_hit) begin
      return dec.word == REG_PORT_STATUS || dec.word == REG_VC_ARB
             || dec.word == REG_PORT_ARB || port_counter_hit(dec.word);
    end
    return 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Reset guard
  // --------------------------------------------------------------------------
  // Ready is held low for the release cycle and the one after it.
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  logic        wr_ready_q;
  logic        wr_fire;
  logic        wr_pend_q;
  logic [AXI_ADDR_W-1:0] wr_addr_q;
  logic [31:0] wr_data_q;
  logic [3:0]  wr_strb_q;
  logic        bvalid_q;
  logic [1:0]  bresp_q;
  decode_t     wr_dec;

  assign wr_fire = wr_ready_q && s_axi_awvalid_i && s_axi_wvalid_i;
  assign wr_dec  = decode(wr_addr_q[15:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ready_q <= 1'b0;
      wr_pend_q  <= 1'b0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
    end else begin
      wr_ready_q <= alive_q && !wr_ready_q && !wr_pend_q && !bvalid_q
                    && s_axi_awvalid_i && s_axi_wvalid_i;
      wr_pend_q  <= wr_fire;
      if (wr_pend_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= mapped(wr_dec) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axi_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_fire) begin
      wr_addr_q <= s_axi_awaddr_i;
      wr_data_q <= s_axi_wdata_i;
      wr_strb_q <= s_axi_wstrb_i;
    end
  end

  assign s_axi_awready_o = wr_ready_q;
  assign s_axi_wready_o  = wr_ready_q;
  assign s_axi_bvalid_o  = bvalid_q;
  assign s_axi_bresp_o   = bresp_q;

  // Write strobes of the decoded register
  logic global_wr;
  logic port_wr;

  assign global_wr = wr_pend_q && wr_dec.global_hit;
  assign port_wr   = wr_pend_q && wr_dec.port_hit;

  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      cfg_wr_o[b].valid = wr_pend_q && wr_dec.cfg_hit && wr_dec.index == port_id_t'(b);
      cfg_wr_o[b].addr  = wr_dec.cfg_addr;
      cfg_wr_o[b].be    = wr_strb_q;
      cfg_wr_o[b].data  = wr_data_q;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [31:0]                     scratch_q;
  logic [15:0]                     acknak_q;
  logic [15:0]                     replay_q;
  logic [15:0]                     updatefc_q;
  logic                            counter_clear;
  logic [NUM_PORTS-1:0][15:0]      vc_arb_q;
  logic [NUM_PORTS-1:0][31:0]      port_arb_q;

  localparam logic [15:0] VC_ARB_RESET   = {DEFAULT_WEIGHT, DEFAULT_WEIGHT, 8'h00};
  localparam logic [31:0] PORT_ARB_RESET = {NUM_PORTS{DEFAULT_WEIGHT}};
  localparam logic [15:0] VC_ARB_MASK    = 16'hFF01;

  assign counter_clear = global_wr && wr_dec.word == REG_COUNTER_CLEAR
                         && wr_strb_q[0] && wr_data_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q  <= '0;
      acknak_q   <= DEFAULT_ACKNAK_LIMIT;
      replay_q   <= DEFAULT_REPLAY_LIMIT;
      updatefc_q <= DEFAULT_UPDATEFC_LIMIT;
      vc_arb_q   <= {NUM_PORTS{VC_ARB_RESET}};
      port_arb_q <= {NUM_PORTS{PORT_ARB_RESET}};
    end else begin
      if (global_wr) begin
        unique case (wr_dec.word)
          REG_SCRATCH:        scratch_q  <= merge_bytes(scratch_q, wr_strb_q, wr_data_q);
          REG_ACKNAK_LIMIT:   acknak_q   <= 16'(merge_bytes({16'h0, acknak_q}, wr_strb_q, wr_data_q));
          REG_REPLAY_LIMIT:   replay_q   <= 16'(merge_bytes({16'h0, replay_q}, wr_strb_q, wr_data_q));
          REG_UPDATEFC_LIMIT: updatefc_q <= 16'(merge_bytes({16'h0, updatefc_q}, wr_strb_q, wr_data_q));
          default: ;
        endcase
      end
      if (port_wr && wr_dec.word == REG_VC_ARB) begin
        vc_arb_q[wr_dec.index] <= VC_ARB_MASK
                                  & 16'(merge_bytes({16'h0, vc_arb_q[wr_dec.index]}, wr_strb_q, wr_data_q));
      end
      if (port_wr && wr_dec.word == REG_PORT_ARB) begin
        port_arb_q[wr_dec.index] <= merge_bytes(port_arb_q[wr_dec.index], wr_strb_q, wr_data_q);
      end
    end
  end

  assign acknak_limit_o   = acknak_q;
  assign replay_limit_o   = replay_q;
  assign updatefc_limit_o = updatefc_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      arb_cfg_o[p]              = '0;
      arb_cfg_o[p].vc_wrr       = vc_arb_q[p][0];
      arb_cfg_o[p].vc_weight[0] = vc_arb_q[p][11:8];
      arb_cfg_o[p].vc_weight[1] = vc_arb_q[p][15:12];
      for (int s = 0; s < NUM_PORTS; s++) begin
        arb_cfg_o[p].port_weight[s] = port_arb_q[p][4*s+:4];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  counter_inc_t [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] port_inc;
  counter_t     [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] port_counter;
  counter_inc_t [NUM_INT_COUNTERS-1:0]                 int_inc;
  counter_t     [NUM_INT_COUNTERS-1:0]                 int_counter;

  always_comb begin
    port_inc = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_inc[p][PCNT_TLP_RX]      = counter_inc_t'(port_count_i[p].tlp_rx);
      port_inc[p][PCNT_TLP_TX]      = counter_inc_t'(port_count_i[p].tlp_tx);
      port_inc[p][PCNT_BYTES_RX]    = counter_inc_t'(port_count_i[p].bytes_rx);
      port_inc[p][PCNT_BYTES_TX]    = counter_inc_t'(port_count_i[p].bytes_tx);
      port_inc[p][PCNT_NAK_RX]      = counter_inc_t'(port_count_i[p].nak_rx);
      port_inc[p][PCNT_NAK_TX]      = counter_inc_t'(port_count_i[p].nak_tx);
      port_inc[p][PCNT_REPLAY]      = counter_inc_t'(port_count_i[p].replay);
      for (int t = 0; t < 6; t++) begin
        port_inc[p][PCNT_STALL0+t]  = counter_inc_t'(core_count_i[p].credit_stall[t]);
      end
      port_inc[p][PCNT_POSTED_DROP] = counter_inc_t'(core_count_i[p].posted_drop);
      port_inc[p][PCNT_CPL_DROP]    = counter_inc_t'(core_count_i[p].cpl_drop);
      port_inc[p][PCNT_WRITE_WAIT]  = counter_inc_t'(core_count_i[p].write_wait);
    end
  end

  always_comb begin
    int_inc                    = '0;
    int_inc[ICNT_CFG_CPL]      = counter_inc_t'(int_event_i.cfg_cpl);
    int_inc[ICNT_UR_CPL]       = counter_inc_t'(int_event_i.ur_cpl);
    int_inc[ICNT_POSTED_DROP]  = counter_inc_t'(int_event_i.posted_drop);
    int_inc[ICNT_CPL_DROP]     = counter_inc_t'(int_event_i.cpl_drop) + counter_inc_t'(int_drop_i);
    int_inc[ICNT_MSG_BCAST]    = counter_inc_t'(int_event_i.msg_bcast);
    int_inc[ICNT_MSG_INTX]     = counter_inc_t'(int_event_i.msg_intx);
    int_inc[ICNT_MSG_ERR]      = counter_inc_t'(int_event_i.msg_err);
    int_inc[ICNT_MSG_OTHER]    = counter_inc_t'(int_event_i.msg_other);
    int_inc[ICNT_CA_CPL]       = counter_inc_t'(int_event_i.ca_cpl);
    int_inc[ICNT_MSG_DROP]     = counter_inc_t'(int_event_i.msg_drop);
    int_inc[ICNT_BCAST_DROP]   = counter_inc_t'(int_event_i.bcast_skip)
                                 + counter_inc_t'(int_copy_drop_i);
    int_inc[ICNT_ERR_FWD_DROP] = counter_inc_t'(int_event_i.err_fwd_drop);
    int_inc[ICNT_UP_DROP]      = counter_inc_t'(int_up_drop_i);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_counters
    gsw_counter_bank #(
      .N(NUM_PORT_COUNTERS)
    ) u_counters (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear),
      .inc_i  (port_inc[p]),
      .count_o(port_counter[p])
    );
  end

  gsw_counter_bank #(
    .N(NUM_INT_COUNTERS)
  ) u_int_counters (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .clear_i(counter_clear),
    .inc_i  (int_inc),
    .count_o(int_counter)
  );

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  logic        rd_ready_q;
  logic        rd_fire;
  logic        rd_pend_q;
  logic [AXI_ADDR_W-1:0] rd_addr_q;
  logic        rvalid_q;
  logic [31:0] rdata_q;
  logic [1:0]  rresp_q;
  decode_t     rd_dec;
  logic [31:0] rd_value;

  assign rd_fire = rd_ready_q && s_axi_arvalid_i;
  assign rd_dec  = decode(rd_addr_q[15:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ready_q <= 1'b0;
      rd_pend_q  <= 1'b0;
      rvalid_q   <= 1'b0;
      rdata_q    <= '0;
      rresp_q    <= RESP_OKAY;
    end else begin
      rd_ready_q <= alive_q && !rd_ready_q && !rd_pend_q && !rvalid_q && s_axi_arvalid_i;
      rd_pend_q  <= rd_fire;
      if (rd_pend_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= mapped(rd_dec) ? rd_value : '0;
        rresp_q  <= mapped(rd_dec) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axi_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      rd_addr_q <= s_axi_araddr_i;
    end
  end

  assign s_axi_arready_o = rd_ready_q;
  assign s_axi_rvalid_o  = rvalid_q;
  assign s_axi_rdata_o   = rdata_q;
  assign s_axi_rresp_o   = rresp_q;
  assign cfg_rd_addr_o   = rd_dec.cfg_addr;

  // Read value
  logic [31:0] link_summary;
  logic [31:0] global_value;
  logic [31:0] port_value;
  port_status_t sel_status;
  logic         sel_presence;
  logic         sel_power_good;
  logic         sel_power_fault;

  always_comb begin
    link_summary = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      link_summary[4*p+:4] = {1'b0, port_status_i[p].link_up, port_status_i[p].dl_state};
    end
  end

  always_comb begin
    global_value = '0;
    if (rd_dec.word >= REG_INT_COUNTER0) begin
      for (int i = 0; i < NUM_INT_COUNTERS; i++) begin
        if (rd_dec.word == REG_INT_COUNTER0 + mgmt_word_t'(i)) begin
          global_value = int_counter[i];
        end
      end
    end else begin
      unique case (rd_dec.word)
        REG_ID:             global_value = MGMT_ID;
        REG_VERSION:        global_value = MGMT_VERSION;
        REG_SCRATCH:        global_value = scratch_q;
        REG_LINK_SUMMARY:   global_value = link_summary;
        REG_ACKNAK_LIMIT:   global_value = {16'h0, acknak_q};
        REG_REPLAY_LIMIT:   global_value = {16'h0, replay_q};
        REG_UPDATEFC_LIMIT: global_value = {16'h0, updatefc_q};
        default:            global_value = '0;
      endcase
    end
  end

  assign sel_status = port_status_i[rd_dec.index];

  // Slot inputs by port number, port 0 has no slot
  logic [NUM_PORTS-1:0] presence_by_port;
  logic [NUM_PORTS-1:0] power_good_by_port;
  logic [NUM_PORTS-1:0] power_fault_by_port;

  assign presence_by_port    = {slot_presence_i, 1'b0};
  assign power_good_by_port  = {slot_power_good_i, 1'b0};
  assign power_fault_by_port = {slot_power_fault_i, 1'b0};
  assign sel_presence        = presence_by_port[rd_dec.index];
  assign sel_power_good      = power_good_by_port[rd_dec.index];
  assign sel_power_fault     = power_fault_by_port[rd_dec.index];

  always_comb begin
    port_value = '0;
    if (port_counter_hit(rd_dec.word)) begin
      for (int i = 0; i < NUM_PORT_COUNTERS; i++) begin
        if (rd_dec.word == REG_PORT_COUNTER0 + mgmt_word_t'(i)) begin
          port_value = port_counter[rd_dec.index][i];
        end
      end
    end else begin
      unique case (rd_dec.word)
        REG_PORT_STATUS: port_value = {17'h0, sel_power_fault, sel_power_good, sel_presence,
                                       2'b00, contained_i[rd_dec.index],
                                       link_disable_i[rd_dec.index],
                                       2'b00, sel_status.vc_ready, 1'b0,
                                       sel_status.link_up, sel_status.dl_state};
        REG_VC_ARB:      port_value = {16'h0, vc_arb_q[rd_dec.index]};
        REG_PORT_ARB:    port_value = port_arb_q[rd_dec.index];
        default:         port_value = '0;
      endcase
    end
  end

  always_comb begin
    rd_value = '0;
    if (rd_dec.cfg_hit) begin
      rd_value = cfg_rd_data_i[rd_dec.index];
    end else if (rd_dec.global_hit) begin
      rd_value = global_value;
    end else if (rd_dec.port_hit) begin
      rd_value = port_value;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT(aw_hold, s_axi_awvalid_i && !s_axi_awready_o |=>
              s_axi_awvalid_i && $stable(s_axi_awaddr_i))
  `GSW_ASSERT(w_hold, s_axi_wvalid_i && !s_axi_wready_o |=>
              s_axi_wvalid_i && $stable(s_axi_wdata_i) && $stable(s_axi_wstrb_i))
  `GSW_ASSERT(ar_hold, s_axi_arvalid_i && !s_axi_arready_o |=>
              s_axi_arvalid_i && $stable(s_axi_araddr_i))
  `GSW_ASSERT(b_hold, s_axi_bvalid_o && !s_axi_bready_i |=>
              s_axi_bvalid_o && $stable(s_axi_bresp_o))
  `GSW_ASSERT(r_hold, s_axi_rvalid_o && !s_axi_rready_i |=>
              s_axi_rvalid_o && $stable(s_axi_rdata_o) && $stable(s_axi_rresp_o))
  `GSW_ASSERT(aw_with_w, s_axi_awready_o == s_axi_wready_o)
  `GSW_ASSERT(ready_after_guard, !(s_axi_awready_o || s_axi_arready_o) || alive_q)
  `GSW_ASSERT(write_handshake, !s_axi_awready_o || (s_axi_awvalid_i && s_axi_wvalid_i))
  `GSW_ASSERT(read_handshake, !s_axi_arready_o || s_axi_arvalid_i)
  `GSW_COVER(cover_slverr_write, s_axi_bvalid_o && s_axi_bresp_o == RESP_SLVERR)
  `GSW_COVER(cover_slverr_read, s_axi_rvalid_o && s_axi_rresp_o == RESP_SLVERR)
  `GSW_COVER(cover_b_stall, s_axi_bvalid_o && !s_axi_bready_i)
  `GSW_COVER(cover_r_stall, s_axi_rvalid_o && !s_axi_rready_i)
  `GSW_COVER(cover_counter_clear, counter_clear)

  `GSW_ASSERT_KNOWN(axi_out_known, {s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o,
                                    s_axi_arready_o, s_axi_rvalid_o})

endmodule

// ============================================================================
// gsw_dpc.sv : downstream port containment of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_dpc
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE = 1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         hot_reset_i,

  // Configuration access
  input  cfg_access_t  access_i,
  output cap_rd_t      rd_o,

  // Triggers
  input  logic         uncor_fatal_i,
  input  logic         uncor_nonfatal_i,
  input  err_msg_t     rx_msg_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The port flags Surprise Down only from DL_Active, so its state is not needed.
  input  port_status_t port_status_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         surprise_down_i,

  // Release requested, and nothing from before it held in the buffer slice
  output logic         release_o,
  input  logic         port_empty_i,

  output logic         contained_o,
  output logic         cpl_abort_o,
  output logic         irq_o,
  output logic         err_cor_o,

  // Severities whose own errors trigger now, and a Surprise Down that
  // triggered two cycles ago, so that the AER sends no message for them
  output logic [2:0]   own_trigger_o,
  output logic         surprise_trigger_o,

  // The received message of this cycle triggers, so it is not forwarded
  output logic         msg_trigger_o
);

  // --------------------------------------------------------------------------
  // Register layout
  // --------------------------------------------------------------------------
  localparam logic [31:0] DPC_HEADER = {12'h000, 4'h1, 16'h001D};
  localparam logic [15:0] DPC_CAP    = 16'h0000;

  localparam logic [1:0] TRIGGER_FATAL    = 2'b01;
  localparam logic [1:0] TRIGGER_NONFATAL = 2'b10;

  localparam logic [1:0] REASON_UNCOR    = 2'b00;
  localparam logic [1:0] REASON_NONFATAL = 2'b01;
  localparam logic [1:0] REASON_FATAL    = 2'b10;

  // Control, reset by a hot reset
  typedef struct packed {
    logic [1:0] trigger_en;
    logic       cpl_control;
    logic       int_en;
    logic       err_cor_en;
  } dpc_ctl_t;

  // Status and source, sticky
  typedef struct packed {
    logic        trigger;
    logic [1:0]  reason;
    logic        int_status;
    logic [15:0] source_id;
  } dpc_sts_t;

  dpc_ctl_t ctl_q;
  dpc_ctl_t ctl_d;
  dpc_sts_t sts_q;
  dpc_sts_t sts_d;
  logic     contained_q;
  logic     contained_d;
  logic     release_q;

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  logic [31:0] cap_ctl_dw;
  logic [31:0] sts_src_dw;

  assign cap_ctl_dw = {11'h0, ctl_q.err_cor_en, ctl_q.int_en, ctl_q.cpl_control,
                       ctl_q.trigger_en, DPC_CAP};
  assign sts_src_dw = {sts_q.source_id, 12'h0, sts_q.int_status, sts_q.reason, sts_q.trigger};

  function automatic logic [31:0] read_dw(input cfg_addr_t   addr,
                                          input logic [31:0] cap_ctl,
                                          input logic [31:0] sts_src);
    unique case (addr)
      CFG_DPC_HDR:     return DPC_HEADER;
      CFG_DPC_CAP_CTL: return cap_ctl;
      CFG_DPC_STS_SRC: return sts_src;
      default:         return '0;
    endcase
  endfunction

  assign rd_o.cfg  = read_dw(access_i.cfg_rd_addr, cap_ctl_dw, sts_src_dw);
  assign rd_o.mgmt = read_dw(access_i.mgmt_rd_addr, cap_ctl_dw, sts_src_dw);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the writable fields of each merged image are taken.
  logic [31:0] new_cap_ctl;
  logic [31:0] sts_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  assign new_cap_ctl = write_dw(cap_ctl_dw, CFG_DPC_CAP_CTL, access_i);
  assign sts_clear   = ones_written(CFG_DPC_STS_SRC, access_i);

  // --------------------------------------------------------------------------
  // Triggers
  // --------------------------------------------------------------------------
  logic       msg_here;
  logic       msg_fatal;
  logic       msg_nonfatal;
  logic       fatal_en;
  logic       nonfatal_en;
  logic       own_trigger;
  logic       trigger;
  logic [1:0] trigger_reason;

  assign msg_here     = rx_msg_i.valid && rx_msg_i.src == port_id_t'(BRIDGE);
  assign msg_fatal    = msg_here && rx_msg_i.severity == SEV_FATAL;
  assign msg_nonfatal = msg_here && rx_msg_i.severity == SEV_NONFATAL;

  assign fatal_en    = ctl_q.trigger_en == TRIGGER_FATAL || ctl_q.trigger_en == TRIGGER_NONFATAL;
  assign nonfatal_en = ctl_q.trigger_en == TRIGGER_NONFATAL;

  assign own_trigger = fatal_en && (uncor_fatal_i || surprise_down_i)
                       || nonfatal_en && uncor_nonfatal_i;

  // Triggers are ignored while contained, also during the flush after a release
  assign trigger = !contained_q && (own_trigger || fatal_en && msg_fatal
                                    || nonfatal_en && msg_nonfatal);

  assign msg_trigger_o = trigger && !own_trigger;

  // Each error is judged alone at its own trigger
  logic       surprise_trigger;
  logic [1:0] surprise_trigger_q;

  assign surprise_trigger = !contained_q && fatal_en && surprise_down_i;

  always_comb begin
    own_trigger_o               = '0;
    own_trigger_o[SEV_FATAL]    = !contained_q && fatal_en;
    own_trigger_o[SEV_NONFATAL] = !contained_q && nonfatal_en;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      surprise_trigger_q <= '0;
    end else begin
      surprise_trigger_q <= {surprise_trigger_q[0], surprise_trigger};
    end
  end

  assign surprise_trigger_o = surprise_trigger_q[1];

  always_comb begin
    if (own_trigger) begin
      trigger_reason = REASON_UNCOR;
    end else if (msg_fatal) begin
      trigger_reason = REASON_FATAL;
    end else begin
      trigger_reason = REASON_NONFATAL;
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always_comb begin
    ctl_d             = ctl_q;
    ctl_d.trigger_en  = new_cap_ctl[17:16];
    ctl_d.cpl_control = new_cap_ctl[18];
    ctl_d.int_en      = new_cap_ctl[19];
    ctl_d.err_cor_en  = new_cap_ctl[20];

    // Writes to a bridge held in reset are lost, sticky fields included
    sts_d = sts_q;
    if (!hot_reset_i) begin
      if (sts_clear[0]) begin
        sts_d.trigger = 1'b0;
      end
      if (sts_clear[3]) begin
        sts_d.int_status = 1'b0;
      end
    end

    if (trigger) begin
      sts_d.trigger    = 1'b1;
      sts_d.reason     = trigger_reason;
      sts_d.int_status = sts_q.int_status || ctl_q.int_en;
      sts_d.source_id  = trigger_reason == REASON_UNCOR ? 16'h0000 : rx_msg_i.requester_id;
    end

    // Contained from a trigger until released and the entries routed to the
    // port before the release have left. The flag is read only from the
    // cycle after the request, once the buffer slice holds it low.
    contained_d = contained_q;
    if (trigger) begin
      contained_d = 1'b1;
    end else if (!sts_q.trigger && !sts_d.trigger && !release_q && port_empty_i) begin
      contained_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else if (hot_reset_i) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_q       <= '0;
      contained_q <= 1'b0;
      release_q   <= 1'b0;
      err_cor_o   <= 1'b0;
    end else begin
      sts_q       <= sts_d;
      contained_q <= contained_d;
      release_q   <= contained_q && sts_q.trigger && !sts_d.trigger;
      err_cor_o   <= trigger && ctl_q.err_cor_en;
    end
  end

  assign contained_o = contained_q;
  assign release_o   = release_q;
  assign cpl_abort_o = ctl_q.cpl_control;
  assign irq_o       = sts_q.trigger && ctl_q.int_en;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(dpc_contained_known, contained_o)
  `GSW_ASSERT(dpc_trigger_contains, sts_q.trigger |-> contained_q)
  `GSW_ASSERT(dpc_no_retrigger, contained_q |-> !trigger)
  `GSW_ASSERT(dpc_reason_defined, sts_q.reason != 2'b11)
  `GSW_COVER(dpc_release_waits, contained_q && !sts_q.trigger && !port_empty_i)
  `GSW_ASSERT(dpc_release_contained, release_q |-> contained_q)
  `GSW_COVER(dpc_error_while_contained, contained_q && own_trigger)
  `GSW_COVER(dpc_surprise_trigger, surprise_trigger)
  `GSW_ASSERT(dpc_surprise_contains, surprise_trigger |=> contained_q)

endmodule

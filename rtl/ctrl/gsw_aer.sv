// ============================================================================
// gsw_aer.sv : advanced error reporting of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_aer
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
  import gsw_tlp_pkg::*;
#(
  parameter int unsigned BRIDGE = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        hot_reset_i,

  // Configuration access
  input  cfg_access_t access_i,
  output cap_rd_t     rd_o,

  // Events
  input  port_err_t   port_err_i,
  input  msg_ur_t     msg_ur_i,
  input  logic        dpc_cor_i,

  // Severities whose errors of this cycle trigger containment, and whether
  // the Surprise Down of two cycles ago did
  input  logic [2:0]  dpc_trigger_i,
  input  logic        dpc_surprise_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the reporting enables matter here.
  input  bridge_ctl_t ctl_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Message requests by severity, and unmasked uncorrectable errors
  output logic [2:0]  report_o,
  output logic        uncor_fatal_o,
  output logic        uncor_nonfatal_o
);

  localparam bit DOWNSTREAM = BRIDGE != UPSTREAM_PORT;

  // --------------------------------------------------------------------------
  // Register layout
  // --------------------------------------------------------------------------
  localparam int unsigned UNC_DL_PROTOCOL   = 4;
  localparam int unsigned UNC_SURPRISE_DOWN = 5;
  localparam int unsigned UNC_POISONED      = 12;
  localparam int unsigned UNC_FC_PROTOCOL   = 13;
  localparam int unsigned UNC_UNEXPECTED    = 16;
  localparam int unsigned UNC_RX_OVERFLOW   = 17;
  localparam int unsigned UNC_MALFORMED     = 18;
  localparam int unsigned UNC_UNSUPPORTED   = 20;
  localparam int unsigned UNC_ACS_VIOLATION = 21;

  localparam int unsigned COR_RECEIVER      = 0;
  localparam int unsigned COR_BAD_TLP       = 6;
  localparam int unsigned COR_BAD_DLLP      = 7;
  localparam int unsigned COR_ROLLOVER      = 8;
  localparam int unsigned COR_TIMEOUT       = 12;
  localparam int unsigned COR_ADVISORY      = 13;

  localparam int unsigned FEP_W = 5;

  typedef logic [31:0] err_bits_t;

  localparam err_bits_t UNC_IMPLEMENTED = DOWNSTREAM ? 32'h0037_3030 : 32'h0037_3010;
  localparam err_bits_t UNC_SEV_RESET   = DOWNSTREAM ? 32'h0006_2030 : 32'h0006_2010;
  localparam err_bits_t UNC_WITH_HEADER = 32'h0037_1000;
  localparam err_bits_t COR_IMPLEMENTED = 32'h0000_31C1;
  localparam err_bits_t COR_MASK_RESET  = 32'h0000_2000;

  localparam logic [31:0] AER_HEADER = {DOWNSTREAM ? ACS_OFFSET : 12'h000, 4'h2, 16'h0001};

  // --------------------------------------------------------------------------
  // Event decode
  // --------------------------------------------------------------------------
  typedef struct packed {
    err_bits_t        unc;
    err_bits_t        cor;
    logic             non_posted;
    logic             hdr_valid;
    logic [3:0][31:0] hdr;
    logic             dpc_cor;
  } event_t;

  event_t     event_d;
  event_t     event_q;
  logic [2:0] event_fmt;
  logic [4:0] event_type;

  assign {event_fmt, event_type} = port_err_i.hdr_log[0][31:24];

  // Errors of one TLP are logged once, the first in this order
  always_comb begin
    event_d = '0;

    if (port_err_i.rx_overflow) begin
      event_d.unc[UNC_RX_OVERFLOW] = 1'b1;
    end else if (port_err_i.malformed) begin
      event_d.unc[UNC_MALFORMED] = 1'b1;
    end else if (port_err_i.acs_violation) begin
      event_d.unc[UNC_ACS_VIOLATION] = 1'b1;
    end else if (port_err_i.unsupported) begin
      event_d.unc[UNC_UNSUPPORTED] = 1'b1;
    end else if (port_err_i.unexpected_cpl) begin
      event_d.unc[UNC_UNEXPECTED] = 1'b1;
    end else if (port_err_i.poisoned) begin
      event_d.unc[UNC_POISONED] = 1'b1;
    end

    event_d.unc[UNC_DL_PROTOCOL]   = port_err_i.dl_protocol;
    event_d.unc[UNC_SURPRISE_DOWN] = DOWNSTREAM && port_err_i.surprise_down;
    event_d.unc[UNC_FC_PROTOCOL]   = port_err_i.fc_protocol;

    event_d.cor[COR_RECEIVER] = port_err_i.receiver_error;
    event_d.cor[COR_BAD_TLP]  = port_err_i.bad_tlp;
    event_d.cor[COR_BAD_DLLP] = port_err_i.bad_dllp;
    event_d.cor[COR_ROLLOVER] = port_err_i.replay_rollover;
    event_d.cor[COR_TIMEOUT]  = port_err_i.replay_timeout;

    event_d.hdr_valid  = port_err_i.hdr_log_valid;
    event_d.hdr        = port_err_i.hdr_log;
    event_d.non_posted = port_err_i.hdr_log_valid
                         && tlp_class(event_fmt, event_type) == CLASS_NP;
    event_d.dpc_cor    = dpc_cor_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  // --------------------------------------------------------------------------
  // Sticky state
  // --------------------------------------------------------------------------
  typedef struct packed {
    err_bits_t        unc_status;
    err_bits_t        unc_mask;
    err_bits_t        unc_severity;
    err_bits_t        cor_status;
    err_bits_t        cor_mask;
    logic [FEP_W-1:0] first_error;
    logic [3:0][31:0] hdr_log;
  } aer_regs_t;

  localparam aer_regs_t AER_REGS_RESET = '{
    unc_severity: UNC_SEV_RESET,
    cor_mask:     COR_MASK_RESET,
    default:      '0
  };

  aer_regs_t regs_q;
  aer_regs_t regs_d;

  // --------------------------------------------------------------------------
  // Register image and reads
  // --------------------------------------------------------------------------
  function automatic logic [31:0] read_dw(input cfg_addr_t addr, input aer_regs_t regs);
    unique case (addr)
      CFG_AER_HDR:          return AER_HEADER;
      CFG_AER_UNC_STS:      return regs.unc_status;
      CFG_AER_UNC_MASK:     return regs.unc_mask;
      CFG_AER_UNC_SEV:      return regs.unc_severity;
      CFG_AER_COR_STS:      return regs.cor_status;
      CFG_AER_COR_MASK:     return regs.cor_mask;
      CFG_AER_CAP_CTL:      return {27'h0, regs.first_error};
      CFG_AER_HDR_LOG0:     return regs.hdr_log[0];
      CFG_AER_HDR_LOG0 + 1: return regs.hdr_log[1];
      CFG_AER_HDR_LOG0 + 2: return regs.hdr_log[2];
      CFG_AER_HDR_LOG3:     return regs.hdr_log[3];
      default:              return '0;
    endcase
  endfunction

  assign rd_o.cfg  = read_dw(access_i.cfg_rd_addr, regs_q);
  assign rd_o.mgmt = read_dw(access_i.mgmt_rd_addr, regs_q);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // Writes to a bridge held in reset are lost, sticky fields included
  cfg_access_t access;

  always_comb begin
    access               = access_i;
    access.cfg_wr.valid  = access_i.cfg_wr.valid && !hot_reset_i;
    access.mgmt_wr.valid = access_i.mgmt_wr.valid && !hot_reset_i;
  end

  err_bits_t unc_clear;
  err_bits_t cor_clear;
  err_bits_t new_unc_mask;
  err_bits_t new_unc_severity;
  err_bits_t new_cor_mask;

  assign unc_clear        = ones_written(CFG_AER_UNC_STS, access) & UNC_IMPLEMENTED;
  assign cor_clear        = ones_written(CFG_AER_COR_STS, access) & COR_IMPLEMENTED;
  assign new_unc_mask     = write_dw(regs_q.unc_mask, CFG_AER_UNC_MASK, access);
  assign new_unc_severity = write_dw(regs_q.unc_severity, CFG_AER_UNC_SEV, access);
  assign new_cor_mask     = write_dw(regs_q.cor_mask, CFG_AER_COR_MASK, access);

  // --------------------------------------------------------------------------
  // Message errors
  // --------------------------------------------------------------------------
  // The internal function registers its record, so it is taken beside the
  // port's events of the previous cycle without a stage of its own here.
  logic      msg_here;
  err_bits_t msg_unc;

  assign msg_here = msg_ur_i.valid && msg_ur_i.src == port_id_t'(BRIDGE);
  assign msg_unc  = msg_here ? err_bits_t'(1) << UNC_UNSUPPORTED : '0;

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------
  err_bits_t port_unmasked;
  err_bits_t msg_unmasked;
  err_bits_t unmasked;
  err_bits_t advisory_cases;
  err_bits_t advisory;
  err_bits_t fatal;
  err_bits_t nonfatal;
  err_bits_t reportable;
  err_bits_t cor_unmasked;
  err_bits_t port_header;
  logic      any_advisory;

  always_comb begin
    advisory_cases                    = '0;
    advisory_cases[UNC_POISONED]      = 1'b1;
    advisory_cases[UNC_UNEXPECTED]    = 1'b1;
    advisory_cases[UNC_UNSUPPORTED]   = event_q.non_posted;
    advisory_cases[UNC_ACS_VIOLATION] = event_q.non_posted;

    // Unsupported Request reports only under its own enable
    reportable                  = '1;
    reportable[UNC_UNSUPPORTED] = ctl_i.ur_en;
  end

  // A message is posted, so its error is never advisory, while a port error
  // on the same bit in the same cycle can be
  assign port_unmasked = event_q.unc & ~regs_q.unc_mask;
  assign msg_unmasked  = msg_unc & ~regs_q.unc_mask;
  assign unmasked      = port_unmasked | msg_unmasked;
  assign advisory      = port_unmasked & ~regs_q.unc_severity & advisory_cases;
  assign fatal         = unmasked & regs_q.unc_severity;
  assign nonfatal      = ((port_unmasked & ~advisory_cases) | msg_unmasked) & ~regs_q.unc_severity;
  assign any_advisory  = |advisory;
  assign cor_unmasked  = event_q.cor & ~regs_q.cor_mask;
  assign port_header   = port_unmasked & UNC_WITH_HEADER;

  // --------------------------------------------------------------------------
  // First error pointer
  // --------------------------------------------------------------------------
  function automatic logic [FEP_W-1:0] lowest_bit(input err_bits_t bits);
    logic [FEP_W-1:0] index;
    index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (bits[i]) begin
        index = FEP_W'(i);
      end
    end
    return index;
  endfunction

  logic             pointer_free;
  logic             take_pointer;
  logic [FEP_W-1:0] new_pointer;
  logic             take_port_header;
  logic             take_msg_header;

  // The pointer is free once its status bit is clear, counting this cycle's clear
  assign pointer_free = !(regs_q.unc_status[regs_q.first_error]
                          && !unc_clear[regs_q.first_error]);
  assign take_pointer = pointer_free && |unmasked;

  // An error with a header goes first, the port's ahead of a message's
  always_comb begin
    if (|port_header) begin
      new_pointer = lowest_bit(port_header);
    end else if (|msg_unmasked) begin
      new_pointer = FEP_W'(UNC_UNSUPPORTED);
    end else begin
      new_pointer = lowest_bit(unmasked);
    end
  end

  assign take_port_header = take_pointer && |port_header && event_q.hdr_valid;
  assign take_msg_header  = take_pointer && !(|port_header) && |msg_unmasked;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always_comb begin
    regs_d = regs_q;

    regs_d.unc_status   = (regs_q.unc_status & ~unc_clear) | event_q.unc | msg_unc;
    regs_d.unc_mask     = new_unc_mask & UNC_IMPLEMENTED;
    regs_d.unc_severity = new_unc_severity & UNC_IMPLEMENTED;
    regs_d.cor_mask     = new_cor_mask & COR_IMPLEMENTED;

    regs_d.cor_status               = (regs_q.cor_status & ~cor_clear) | event_q.cor;
    regs_d.cor_status[COR_ADVISORY] = regs_d.cor_status[COR_ADVISORY] || any_advisory;

    if (take_pointer) begin
      regs_d.first_error = new_pointer;
    end
    if (take_port_header) begin
      regs_d.hdr_log = event_q.hdr;
    end else if (take_msg_header) begin
      regs_d.hdr_log = msg_ur_i.hdr;
    end
  end

  // Sticky: a hot reset leaves these alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= AER_REGS_RESET;
    end else begin
      regs_q <= regs_d;
    end
  end

  // --------------------------------------------------------------------------
  // Message requests and containment triggers
  // --------------------------------------------------------------------------
  logic [2:0] report_d;
  logic [2:0] report_q;
  logic       uncor_fatal_q;
  logic       uncor_nonfatal_q;

  // Surprise Down triggers on its own, two cycles before the other errors,
  // so its message request is kept apart and judged by that earlier trigger
  err_bits_t  other_errors;
  logic [2:0] surprise_d;
  logic [2:0] surprise_q;

  assign other_errors = ~(err_bits_t'(1) << UNC_SURPRISE_DOWN);

  always_comb begin
    report_d               = '0;
    report_d[SEV_COR]      = ctl_i.cor_en
                             && (|cor_unmasked || event_q.dpc_cor
                                 || (any_advisory && !regs_q.cor_mask[COR_ADVISORY]));
    report_d[SEV_NONFATAL] = (ctl_i.nonfatal_en || ctl_i.serr_en)
                             && |(nonfatal & reportable & other_errors);
    report_d[SEV_FATAL]    = (ctl_i.fatal_en || ctl_i.serr_en)
                             && |(fatal & reportable & other_errors);

    surprise_d               = '0;
    surprise_d[SEV_NONFATAL] = (ctl_i.nonfatal_en || ctl_i.serr_en)
                               && nonfatal[UNC_SURPRISE_DOWN];
    surprise_d[SEV_FATAL]    = (ctl_i.fatal_en || ctl_i.serr_en) && fatal[UNC_SURPRISE_DOWN];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q         <= '0;
      surprise_q       <= '0;
      uncor_fatal_q    <= 1'b0;
      uncor_nonfatal_q <= 1'b0;
    end else begin
      report_q         <= report_d;
      surprise_q       <= surprise_d;
      uncor_fatal_q    <= |(fatal & other_errors);
      uncor_nonfatal_q <= |(nonfatal & other_errors);
    end
  end

  // An error that triggers containment is reported by the trigger alone
  assign report_o = (report_q & ~dpc_trigger_i) | (dpc_surprise_i ? '0 : surprise_q);
  assign uncor_fatal_o    = uncor_fatal_q;
  assign uncor_nonfatal_o = uncor_nonfatal_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(aer_event_known, event_q.unc | event_q.cor)
  `GSW_ASSERT_KNOWN(aer_msg_known, msg_here)
  `GSW_ASSERT(aer_status_implemented, (regs_q.unc_status & ~UNC_IMPLEMENTED) == '0
                                      && (regs_q.cor_status & ~COR_IMPLEMENTED) == '0)
  `GSW_ASSERT(aer_one_header_error, $onehot0(event_q.unc & UNC_WITH_HEADER))
  `GSW_ASSERT(aer_no_upstream_surprise, DOWNSTREAM || !regs_q.unc_status[UNC_SURPRISE_DOWN])
  `GSW_ASSERT(aer_pointer_follows_error, take_pointer |=> regs_q.unc_status[regs_q.first_error])
  `GSW_ASSERT(aer_no_cor_suppress, !dpc_trigger_i[SEV_COR])
  `GSW_COVER(aer_pointer_held, !pointer_free && |unmasked)
  `GSW_COVER(aer_advisory, any_advisory)
  `GSW_COVER(aer_report_suppressed, |(report_q & dpc_trigger_i))
  `GSW_COVER(aer_surprise_suppressed, |surprise_q && dpc_surprise_i)

endmodule

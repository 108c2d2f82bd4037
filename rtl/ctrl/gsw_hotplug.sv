// ============================================================================
// gsw_hotplug.sv : hot-plug slot of one downstream bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_hotplug
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE           = 1,
  parameter int unsigned POWER_ON_TIMEOUT = 16384
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         hot_reset_i,

  // Configuration access
  input  cfg_access_t  access_i,
  output cap_rd_t      rd_o,

  // Slot, inputs synchronized
  input  logic         presence_i,
  input  logic         attn_button_i,
  input  logic         power_fault_i,
  input  logic         power_good_i,
  output logic         power_en_o,
  output logic [1:0]   attn_ind_o,
  output logic [1:0]   power_ind_o,

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the DL state of the port is needed here.
  input  port_status_t port_status_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Link held down while the slot has no power
  output logic         link_hold_o,
  output logic         irq_o
);

  localparam int unsigned TIMER_W    = $clog2(POWER_ON_TIMEOUT);
  localparam logic [1:0]  IND_OFF    = 2'b11;
  localparam int unsigned SLOT_NUM_W = 13;

  typedef enum logic [1:0] {
    SLOT_OFF      = 2'd0,
    SLOT_POWERING = 2'd1,
    SLOT_ON       = 2'd2
  } slot_state_e;

  // Interrupt enables and status, cleared by a configuration reset
  typedef struct packed {
    logic button_en;
    logic fault_en;
    logic presence_en;
    logic cmd_en;
    logic hp_int_en;
    logic dll_en;
    logic button;
    logic fault;
    logic presence_chg;
    logic cmd_done;
    logic dll_chg;
    logic cmd_pending;
  } slot_regs_t;

  // Power and indicators, cleared by a core reset only
  typedef struct packed {
    logic [1:0]  attn_ind;
    logic [1:0]  power_ind;
    logic        power_off;
    slot_state_e state;
  } slot_power_t;

  localparam slot_power_t SLOT_POWER_RESET = '{
    attn_ind:  IND_OFF,
    power_ind: IND_OFF,
    power_off: 1'b0,
    state:     SLOT_OFF
  };

  slot_regs_t             regs_q;
  slot_regs_t             regs_d;
  slot_power_t            power_q;
  slot_power_t            power_d;
  logic [TIMER_W-1:0]     timer_q;
  logic [TIMER_W-1:0]     timer_d;

  // --------------------------------------------------------------------------
  // Slot events
  // --------------------------------------------------------------------------
  logic [1:0] settle_q;
  logic       primed;
  logic       presence_q;
  logic       button_q;
  logic       fault_q;
  logic       dl_active_q;
  logic       dl_active;

  logic       button_event;
  logic       fault_edge;
  logic       presence_event;
  logic       presence_lost;
  logic       dll_event;

  assign dl_active = port_status_i.dl_state == DL_ACTIVE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q    <= '0;
      presence_q  <= 1'b0;
      button_q    <= 1'b0;
      fault_q     <= 1'b0;
      dl_active_q <= 1'b0;
    end else begin
      settle_q    <= primed ? settle_q : settle_q + 2'd1;
      presence_q  <= presence_i;
      button_q    <= attn_button_i;
      fault_q     <= power_fault_i;
      dl_active_q <= dl_active;
    end
  end

  // Edges are ignored until the input synchronizers have filled after reset
  assign primed         = settle_q == 2'd3;
  assign button_event   = primed && attn_button_i && !button_q;
  assign fault_edge     = primed && power_fault_i && !fault_q;
  assign presence_event = primed && (presence_i != presence_q);
  assign presence_lost  = presence_event && !presence_i;
  assign dll_event      = primed && (dl_active != dl_active_q);

  // --------------------------------------------------------------------------
  // Register image
  // --------------------------------------------------------------------------
  logic [31:0] slot_cap;
  logic [31:0] slot_ctl;

  assign slot_cap = {SLOT_NUM_W'(BRIDGE), 1'b0, 1'b0, 2'b00, 8'h00,
                     1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1};

  assign slot_ctl = {7'h0, regs_q.dll_chg, 1'b0, presence_i, 1'b0,
                     regs_q.cmd_done, regs_q.presence_chg, 1'b0, regs_q.fault, regs_q.button,
                     3'h0, regs_q.dll_en, 1'b0, power_q.power_off,
                     power_q.power_ind, power_q.attn_ind,
                     regs_q.hp_int_en, regs_q.cmd_en, regs_q.presence_en, 1'b0,
                     regs_q.fault_en, regs_q.button_en};

  function automatic logic [31:0] read_dw(input cfg_addr_t   addr,
                                          input logic [31:0] cap,
                                          input logic [31:0] ctl);
    unique case (addr)
      CFG_SLOT_CAP: return cap;
      CFG_SLOT_CTL: return ctl;
      default:      return '0;
    endcase
  endfunction

  assign rd_o.cfg  = read_dw(access_i.cfg_rd_addr, slot_cap, slot_ctl);
  assign rd_o.mgmt = read_dw(access_i.mgmt_rd_addr, slot_cap, slot_ctl);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  logic        cfg_hit;
  logic        mgmt_hit;
  logic        command;

  // Only the writable fields and the write-one-to-clear bits are taken.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] new_ctl;
  logic [31:0] ones;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cfg_hit  = access_i.cfg_wr.valid && access_i.cfg_wr.addr == CFG_SLOT_CTL && !hot_reset_i;
  assign mgmt_hit = access_i.mgmt_wr.valid && access_i.mgmt_wr.addr == CFG_SLOT_CTL && !hot_reset_i;

  // A write to the Slot Status half alone is no command
  assign command = (cfg_hit && |access_i.cfg_wr.be[1:0]) || (mgmt_hit && |access_i.mgmt_wr.be[1:0]);

  assign new_ctl = hot_reset_i ? slot_ctl : write_dw(slot_ctl, CFG_SLOT_CTL, access_i);
  assign ones    = hot_reset_i ? '0 : ones_written(CFG_SLOT_CTL, access_i);

  // --------------------------------------------------------------------------
  // Power controller
  // --------------------------------------------------------------------------
  logic power_fault;
  logic timed_out;
  logic powering_done;
  logic cmd_done_event;

  assign timed_out = power_q.state == SLOT_POWERING && !power_good_i
                     && timer_q == TIMER_W'(POWER_ON_TIMEOUT - 1);

  assign power_fault = fault_edge || timed_out
                       || (power_q.state == SLOT_ON && !power_good_i);

  always_comb begin
    power_d           = power_q;
    timer_d           = '0;
    power_d.attn_ind  = new_ctl[7:6];
    power_d.power_ind = new_ctl[9:8];
    power_d.power_off = new_ctl[10];

    unique case (power_q.state)
      SLOT_OFF: begin
        if (power_fault) begin
          power_d.power_off = 1'b1;
        end else if (!power_d.power_off && primed) begin
          power_d.state = SLOT_POWERING;
        end
      end

      SLOT_POWERING: begin
        timer_d = timer_q + TIMER_W'(1);
        if (power_fault || presence_lost) begin
          power_d.state     = SLOT_OFF;
          power_d.power_off = 1'b1;
        end else if (power_d.power_off) begin
          power_d.state = SLOT_OFF;
        end else if (power_good_i) begin
          power_d.state = SLOT_ON;
        end
      end

      SLOT_ON: begin
        if (power_fault) begin
          power_d.state     = SLOT_OFF;
          power_d.power_off = 1'b1;
        end else if (power_d.power_off) begin
          power_d.state = SLOT_OFF;
        end
      end

      default: begin
        power_d.state     = SLOT_OFF;
        power_d.power_off = 1'b1;
      end
    endcase

    if (power_d.state != SLOT_POWERING) begin
      timer_d = '0;
    end
  end

  // A command ends when the slot is not powering after it, so one that starts
  // or meets a power-on completes with that power-on.
  assign powering_done  = power_q.state == SLOT_POWERING && power_d.state != SLOT_POWERING;
  assign cmd_done_event = (command && power_d.state != SLOT_POWERING)
                          || (regs_q.cmd_pending && powering_done);

  // --------------------------------------------------------------------------
  // Control and status
  // --------------------------------------------------------------------------
  always_comb begin
    regs_d              = regs_q;
    regs_d.button_en    = new_ctl[0];
    regs_d.fault_en     = new_ctl[1];
    regs_d.presence_en  = new_ctl[3];
    regs_d.cmd_en       = new_ctl[4];
    regs_d.hp_int_en    = new_ctl[5];
    regs_d.dll_en       = new_ctl[12];

    // An event in the cycle of a clear keeps the bit set
    regs_d.button       = (regs_q.button && !ones[16]) || button_event;
    regs_d.fault        = (regs_q.fault && !ones[17]) || power_fault;
    regs_d.presence_chg = (regs_q.presence_chg && !ones[19]) || presence_event;
    regs_d.cmd_done     = (regs_q.cmd_done && !ones[20]) || cmd_done_event;
    regs_d.dll_chg      = (regs_q.dll_chg && !ones[24]) || dll_event;
    regs_d.cmd_pending  = power_d.state == SLOT_POWERING && (regs_q.cmd_pending || command);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= '0;
    end else if (hot_reset_i) begin
      regs_q <= '0;
    end else begin
      regs_q <= regs_d;
    end
  end

  // The power controller runs through configuration resets, so a hot reset
  // never removes power from a slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= SLOT_POWER_RESET;
      timer_q <= '0;
    end else begin
      power_q <= power_d;
      timer_q <= timer_d;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign power_en_o  = power_q.state != SLOT_OFF;
  assign attn_ind_o  = power_q.attn_ind;
  assign power_ind_o = power_q.power_ind;
  assign link_hold_o = power_q.state != SLOT_ON;

  assign irq_o = regs_q.hp_int_en && |{regs_q.button && regs_q.button_en,
                                       regs_q.fault && regs_q.fault_en,
                                       regs_q.presence_chg && regs_q.presence_en,
                                       regs_q.cmd_done && regs_q.cmd_en,
                                       regs_q.dll_chg && regs_q.dll_en};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(state_known, power_q.state)
  `GSW_ASSERT_KNOWN(outputs_known, {power_en_o, attn_ind_o, power_ind_o, link_hold_o, irq_o})
  `GSW_ASSERT(state_legal, power_q.state inside {SLOT_OFF, SLOT_POWERING, SLOT_ON})
  `GSW_ASSERT(off_reads_off, $past(primed) && power_q.state == SLOT_OFF |-> power_q.power_off)
  `GSW_ASSERT(timer_idle, power_q.state == SLOT_POWERING || timer_q == '0)
  `GSW_ASSERT(pending_only_powering, !regs_q.cmd_pending || power_q.state == SLOT_POWERING)
  `GSW_ASSERT(fault_turns_off, power_fault && power_q.state != SLOT_OFF
              |=> power_q.state == SLOT_OFF && power_q.power_off)
  `GSW_ASSERT(on_from_powering, power_q.state == SLOT_ON && $past(power_q.state) != SLOT_ON
              |-> $past(power_q.state) == SLOT_POWERING && $past(power_good_i))
  `GSW_COVER(cover_power_on, power_q.state == SLOT_POWERING && power_d.state == SLOT_ON)
  `GSW_COVER(cover_timeout, timed_out)
  `GSW_COVER(cover_removed_powering, power_q.state == SLOT_POWERING && presence_lost)
  `GSW_COVER(cover_command_while_powering, command && regs_q.cmd_pending)

endmodule

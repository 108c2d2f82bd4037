// ============================================================================
// gsw_model_irq.svh : hot-plug, MSI, INTx and PME prediction
// ============================================================================

// Included in gsw_model_pkg after the bridge and model classes.

typedef class gsw_irq_model;

// The model of the running environment, for the register hooks of gsw_bridge
gsw_irq_model irq_handle;

// ============================================================================
// Register layout
// ============================================================================
localparam int SLOT_CAP_DW    = 21;
localparam int SLOT_CTL_DW    = 22;
localparam int MSI_CTL_DW     = 32;
localparam int MSI_ADDR_DW    = 33;
localparam int MSI_ADDR_HI_DW = 34;
localparam int MSI_DATA_DW    = 35;
localparam int MSI_MASK_DW    = 36;
localparam int MSI_PEND_DW    = 37;

// Slot Control (bits 15:0) and Slot Status (bits 31:16)
localparam logic [31:0] SLOT_ABP_EN    = 32'h0000_0001;
localparam logic [31:0] SLOT_PFD_EN    = 32'h0000_0002;
localparam logic [31:0] SLOT_PDC_EN    = 32'h0000_0008;
localparam logic [31:0] SLOT_CC_EN     = 32'h0000_0010;
localparam logic [31:0] SLOT_HPI_EN    = 32'h0000_0020;
localparam logic [31:0] SLOT_ATTN_IND  = 32'h0000_00C0;
localparam logic [31:0] SLOT_POWER_IND = 32'h0000_0300;
localparam logic [31:0] SLOT_PCC       = 32'h0000_0400;
localparam logic [31:0] SLOT_DLLSC_EN  = 32'h0000_1000;
localparam logic [31:0] SLOT_ABP       = 32'h0001_0000;
localparam logic [31:0] SLOT_PFD       = 32'h0002_0000;
localparam logic [31:0] SLOT_PDC       = 32'h0008_0000;
localparam logic [31:0] SLOT_CC        = 32'h0010_0000;
localparam logic [31:0] SLOT_PDS       = 32'h0040_0000;
localparam logic [31:0] SLOT_DLLSC     = 32'h0100_0000;

localparam logic [31:0] SLOT_CTL_RW     = 32'h0000_17FB;
localparam logic [31:0] SLOT_STS_W1C    = 32'h011B_0000;
localparam logic [31:0] SLOT_KEPT       = 32'h0000_07C0;
localparam logic [31:0] SLOT_CTL_RESET  = 32'h0000_03C0;

localparam logic [31:0] MSI_ENABLE      = 32'h0001_0000;
localparam logic [31:0] CMD_INT_DISABLE = 32'h0000_0400;

// ============================================================================
// Interrupt and message model
// ============================================================================
localparam int POWER_ON_TIMEOUT = 16384;

typedef enum int {
  POWER_OFF,
  POWER_POWERING,
  POWER_ON
} power_state_e;

class gsw_irq_model;
  gsw_ref_model  model;
  gsw_scoreboard sb;
  longint        serial;
  string         log[$];
  bit            verbose;

  // Slot inputs as last sampled, and the power controller
  bit            primed[NUM_PORTS];
  bit            presence[NUM_PORTS];
  bit            button[NUM_PORTS];
  bit            fault[NUM_PORTS];
  bit            good[NUM_PORTS];
  power_state_e  power[NUM_PORTS];
  bit            power_command[NUM_PORTS];
  int            power_timer[NUM_PORTS];
  logic [31:0]   slot_kept[NUM_PORTS];

  // Interrupt state of each bridge
  bit            level_q[NUM_PORTS];
  bit            own_intx[NUM_PORTS];
  bit            dpc_level[NUM_PORTS];

  // Virtual wires received from each downstream port, and the levels sent upstream
  bit [3:0]      port_wires[NUM_PORTS];
  bit [3:0]      sent_wires;

  // PME_Turn_Off in progress and the ports still owing PME_TO_Ack
  bit                 pme_active;
  bit [NUM_PORTS-1:0] pme_waiting;

  // Counts for the tests
  int            msi_owed[NUM_PORTS];
  int            intx_owed;
  int            pme_acks_owed;

  function new(gsw_ref_model ref_model, gsw_scoreboard scoreboard);
    model      = ref_model;
    sb         = scoreboard;
    verbose    = 1'b0;
    irq_handle = this;
    reset();
  endfunction

  function void reset();
    serial = 0;
    log.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      primed[port]        = 1'b0;
      presence[port]      = 1'b0;
      button[port]        = 1'b0;
      fault[port]         = 1'b0;
      good[port]          = 1'b0;
      power[port]         = POWER_OFF;
      power_command[port] = 1'b0;
      power_timer[port]   = 0;
      slot_kept[port]     = SLOT_CTL_RESET;
      level_q[port]       = 1'b0;
      own_intx[port]      = 1'b0;
      dpc_level[port]     = 1'b0;
      port_wires[port]    = '0;
      msi_owed[port]      = 0;
      define_regs(model.bridges[port]);
    end
    sent_wires    = '0;
    pme_active    = 1'b0;
    pme_waiting   = '0;
    intx_owed     = 0;
    pme_acks_owed = 0;
  endfunction

  function void note(string text);
    log.push_back(text);
    if (verbose) $display("[IRQ] %s", text);
  endfunction

  // ==========================================================================
  // Register images
  // ==========================================================================
  // Called from every configuration reset of a bridge. PCC, the indicators and
  // the power controller survive it; status, enables, MSI and wires do not.
  function void define_regs(gsw_bridge bridge);
    int port;
    port = bridge.port;

    bridge.define_reg(MSI_CTL_DW,     32'h0180_0005, 32'h0071_0000);
    bridge.define_reg(MSI_ADDR_DW,    32'h0000_0000, 32'hFFFF_FFFC);
    bridge.define_reg(MSI_ADDR_HI_DW, 32'h0000_0000, 32'hFFFF_FFFF);
    bridge.define_reg(MSI_DATA_DW,    32'h0000_0000, 32'h0000_FFFF);
    bridge.define_reg(MSI_MASK_DW,    32'h0000_0000, 32'h0000_0001);
    bridge.define_reg(MSI_PEND_DW,    32'h0000_0000, 32'h0000_0000);

    if (port == UPSTREAM_PORT) begin
      bridge.define_reg(SLOT_CAP_DW, 32'h0, 32'h0);
      bridge.define_reg(SLOT_CTL_DW, 32'h0, 32'h0);
    end else begin
      bridge.define_reg(SLOT_CAP_DW, slot_capabilities(port), 32'h0);
      bridge.define_reg(SLOT_CTL_DW, slot_kept[port] & SLOT_KEPT, 32'h0);
      if (presence[port]) bridge.regs[SLOT_CTL_DW] |= SLOT_PDS;
    end
    level_q[port] = 1'b0;
    if (own_intx[port] || port_wires[port] != 0) begin
      own_intx[port]   = 1'b0;
      port_wires[port] = '0;
      update_wires();
    end
  endfunction

  // Attention button, power controller, both indicators, hot-plug capable,
  // Command Completed supported, physical slot number equal to the port number
  function logic [31:0] slot_capabilities(int port);
    logic [31:0] value;
    value        = 32'h0000_005B;
    value[31:19] = 13'(port);
    return value;
  endfunction

  function void set_slot(int port, logic [31:0] value);
    model.bridges[port].regs[SLOT_CTL_DW] = value;
    slot_kept[port] = value;
  endfunction

  // Status events are lost while the bridge is held in configuration reset
  function bit held(int port);
    return !model.port_active[UPSTREAM_PORT] || model.bridges[UPSTREAM_PORT].secondary_reset();
  endfunction

  function void set_status(int port, logic [31:0] bits);
    if (held(port)) return;
    set_slot(port, model.bridges[port].regs[SLOT_CTL_DW] | bits);
  endfunction

  // ==========================================================================
  // Configuration writes of the slot, MSI and command registers
  // ==========================================================================
  // Returns 1 when the write was taken here
  function bit config_write(gsw_bridge bridge, int index, logic [3:0] byte_enable,
                            logic [31:0] data);
    logic [31:0] byte_mask;
    logic [31:0] old_value;
    logic [31:0] new_value;
    int          port;
    port      = bridge.port;
    byte_mask = {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}},
                 {8{byte_enable[0]}}};

    if (index == SLOT_CTL_DW) begin
      if (port == UPSTREAM_PORT) return 1'b1;
      old_value = bridge.regs[index];
      new_value = (old_value & ~(SLOT_CTL_RW & byte_mask)) | (data & SLOT_CTL_RW & byte_mask);
      new_value &= ~(data & SLOT_STS_W1C & byte_mask);
      set_slot(port, new_value);
      if (byte_enable[1:0] != 2'b00) begin
        slot_command(port, old_value, new_value);
      end
      evaluate(port);
      return 1'b1;
    end

    if (index == MSI_MASK_DW || index == MSI_CTL_DW || index == CFG_COMMAND) begin
      old_value = bridge.regs[index];
      new_value = (old_value & ~(bridge.wmask[index] & byte_mask)) |
                  (data & bridge.wmask[index] & byte_mask);
      if (bridge.w1c.exists(index)) new_value &= ~(data & bridge.w1c[index] & byte_mask);
      bridge.regs[index] = new_value;
      evaluate(port);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write of Slot Control is a command. Only a power-on completes later.
  function void slot_command(int port, logic [31:0] old_value, logic [31:0] new_value);
    bit pcc_on;
    pcc_on = (new_value & SLOT_PCC) == 0;
    if (pcc_on && power[port] == POWER_OFF) begin
      power[port]         = POWER_POWERING;
      power_command[port] = 1'b1;
      power_timer[port]   = 0;
      note($sformatf("port %0d power-on command", port));
      return;
    end
    if (!pcc_on && power[port] != POWER_OFF) begin
      power_off(port);
      note($sformatf("port %0d power-off command", port));
      set_status(port, SLOT_CC);
      return;
    end
    if (power[port] == POWER_POWERING && power_command[port]) return;
    set_status(port, SLOT_CC);
  endfunction

  // The slot turns Off and hardware sets PCC
  function void power_off(int port);
    power[port] = POWER_OFF;
    set_slot(port, model.bridges[port].regs[SLOT_CTL_DW] | SLOT_PCC);
  endfunction

  // Powering ends, in On or in Off
  function void powering_done(int port, bit on);
    if (on) begin
      power[port] = POWER_ON;
    end else begin
      power_off(port);
    end
    if (power_command[port]) set_status(port, SLOT_CC);
    power_command[port] = 1'b0;
  endfunction

  // ==========================================================================
  // Slot inputs, sampled once a cycle after reset
  // ==========================================================================
  function void sample(int port, bit presence_now, bit button_now, bit fault_now, bit good_now);
    logic [31:0] status;
    if (port == UPSTREAM_PORT) return;
    if (!primed[port]) begin
      primed[port]   = 1'b1;
      presence[port] = presence_now;
      button[port]   = button_now;
      fault[port]    = fault_now;
      good[port]     = good_now;
      set_presence_state(port);

      // PCC resets to 0, so the slot starts a power-on that is not a command
      if ((model.bridges[port].regs[SLOT_CTL_DW] & SLOT_PCC) == 0) begin
        power[port]         = POWER_POWERING;
        power_command[port] = 1'b0;
        power_timer[port]   = 0;
      end
      return;
    end

    status = 32'h0;
    if (presence_now != presence[port]) begin
      status |= SLOT_PDC;
      note($sformatf("port %0d presence %0b", port, presence_now));
      if (!presence_now && power[port] == POWER_POWERING) begin
        note($sformatf("port %0d card removed while powering", port));
        powering_done(port, 1'b0);
      end
    end
    if (button_now && !button[port]) begin
      status |= SLOT_ABP;
      note($sformatf("port %0d attention button", port));
    end
    if (fault_now && !fault[port]) begin
      status |= SLOT_PFD;
      note($sformatf("port %0d power fault input", port));
      if (power[port] == POWER_POWERING) begin
        powering_done(port, 1'b0);
      end else if (power[port] == POWER_ON) begin
        power_off(port);
      end
    end
    presence[port] = presence_now;
    button[port]   = button_now;
    fault[port]    = fault_now;
    good[port]     = good_now;
    set_presence_state(port);

    if (power[port] == POWER_ON && !good_now) begin
      status |= SLOT_PFD;
      note($sformatf("port %0d power good lost", port));
      power_off(port);
    end else if (power[port] == POWER_POWERING) begin
      if (good_now) begin
        note($sformatf("port %0d power good", port));
        powering_done(port, 1'b1);
      end else if (++power_timer[port] > POWER_ON_TIMEOUT) begin
        status |= SLOT_PFD;
        note($sformatf("port %0d power good timed out", port));
        powering_done(port, 1'b0);
      end
    end
    if (status != 0) set_status(port, status);
    evaluate(port);
  endfunction

  function void set_presence_state(int port);
    if (presence[port]) begin
      model.bridges[port].regs[SLOT_CTL_DW] |= SLOT_PDS;
    end else begin
      model.bridges[port].regs[SLOT_CTL_DW] &= ~SLOT_PDS;
    end
  endfunction

  // Entry to or exit from DL_Active of a port
  function void dl_changed(int port, bit active);
    note($sformatf("port %0d DL %s", port, active ? "active" : "down"));
    if (port == UPSTREAM_PORT) begin
      if (!active) begin
        pme_active  = 1'b0;
        pme_waiting = '0;
      end
      update_wires();
      return;
    end
    set_status(port, SLOT_DLLSC);
    if (!active) begin
      clear_wires(port);
      if (pme_waiting[port]) begin
        pme_waiting[port] = 1'b0;
        pme_check();
      end
    end
    evaluate(port);
  endfunction

  // Expected slot outputs
  function bit power_enable(int port);
    return power[port] != POWER_OFF;
  endfunction

  // Presence plays no part in the hold
  function bit link_held(int port);
    return power[port] != POWER_ON;
  endfunction

  function logic [1:0] attention_indicator(int port);
    return model.bridges[port].regs[SLOT_CTL_DW][7:6];
  endfunction

  function logic [1:0] power_indicator(int port);
    return model.bridges[port].regs[SLOT_CTL_DW][9:8];
  endfunction

  // ==========================================================================
  // Interrupt levels, MSI and the bridge's own INTx wire
  // ==========================================================================
  function bit hotplug_level(int port);
    logic [31:0] slot;
    if (port == UPSTREAM_PORT) return 1'b0;
    slot = model.bridges[port].regs[SLOT_CTL_DW];
    if ((slot & SLOT_HPI_EN) == 0) return 1'b0;
    return ((slot & SLOT_ABP) != 0 && (slot & SLOT_ABP_EN) != 0) ||
           ((slot & SLOT_PFD) != 0 && (slot & SLOT_PFD_EN) != 0) ||
           ((slot & SLOT_PDC) != 0 && (slot & SLOT_PDC_EN) != 0) ||
           ((slot & SLOT_CC) != 0 && (slot & SLOT_CC_EN) != 0) ||
           ((slot & SLOT_DLLSC) != 0 && (slot & SLOT_DLLSC_EN) != 0);
  endfunction

  function bit msi_enabled(int port);
    return (model.bridges[port].regs[MSI_CTL_DW] & MSI_ENABLE) != 0;
  endfunction

  // MSI on a rising edge of the level, held pending while masked or without
  // Bus Master Enable, and dropped when the level falls or MSI is disabled
  function void evaluate(int port);
    bit        level;
    bit        may_send;
    gsw_bridge bridge;
    bridge   = model.bridges[port];
    level    = hotplug_level(port) || dpc_level[port];
    may_send = bridge.bus_master() && !bridge.regs[MSI_MASK_DW][0];

    if (!msi_enabled(port) || !level) begin
      if (bridge.regs[MSI_PEND_DW][0]) note($sformatf("bridge %0d MSI pending cleared", port));
      bridge.regs[MSI_PEND_DW][0] = 1'b0;
    end else if (!level_q[port] || bridge.regs[MSI_PEND_DW][0]) begin
      if (may_send) begin
        bridge.regs[MSI_PEND_DW][0] = 1'b0;
        owe_msi(port);
      end else if (!bridge.regs[MSI_PEND_DW][0]) begin
        bridge.regs[MSI_PEND_DW][0] = 1'b1;
        note($sformatf("bridge %0d MSI pending", port));
      end
    end
    level_q[port]  = level;
    own_intx[port] = level && !msi_enabled(port) &&
                     (bridge.regs[CFG_COMMAND] & CMD_INT_DISABLE) == 0;
    update_wires();
  endfunction

  function void owe_msi(int port);
    gsw_ref_tlp  tlp;
    dword_t      payload[$];
    logic [63:0] address;
    logic [15:0] data;
    gsw_bridge   bridge;
    bridge  = model.bridges[port];
    address = {bridge.regs[MSI_ADDR_HI_DW], bridge.regs[MSI_ADDR_DW][31:2], 2'b00};
    data    = bridge.regs[MSI_DATA_DW][15:0];
    payload.push_back({data[7:0], data[15:8], 16'h0000});
    tlp = mem_write(address, model.bridge_id(port), 8'h00, payload);
    tlp.note = $sformatf("MSI of bridge %0d", port);
    msi_owed[port]++;
    note($sformatf("bridge %0d MSI to %0h data %04h", port, address, data));
    owe_upstream(tlp);
  endfunction

  // ==========================================================================
  // INTx aggregation
  // ==========================================================================
  // Wire w of port p arrives at the upstream bridge on wire (w + p - 1) mod 4,
  // and so does the own INTA of bridge p. The upstream bridge's INTA is wire A.
  function bit [3:0] swizzle(int port, bit [3:0] wires);
    bit [3:0] result;
    result = '0;
    for (int pin = 0; pin < 4; pin++) begin
      if (wires[pin]) result[(pin + port - 1) % 4] = 1'b1;
    end
    return result;
  endfunction

  function bit [3:0] upstream_wires();
    bit [3:0] result;
    result = own_intx[UPSTREAM_PORT] ? 4'b0001 : 4'b0000;
    for (int port = 1; port < NUM_PORTS; port++) begin
      result |= swizzle(port, port_wires[port] | {3'b000, own_intx[port]});
    end
    return result;
  endfunction

  // Nothing is sent while port 0 is down, and the sent levels are forgotten
  function void update_wires();
    bit [3:0] wanted;
    if (!model.port_active[UPSTREAM_PORT]) begin
      sent_wires = '0;
      return;
    end
    wanted = upstream_wires();
    for (int pin = 0; pin < 4; pin++) begin
      if (wanted[pin] != sent_wires[pin]) begin
        owe_intx(pin, wanted[pin]);
      end
    end
    sent_wires = wanted;
  endfunction

  function void owe_intx(int pin, bit level);
    gsw_ref_tlp tlp;
    logic [7:0] code;
    code = (level ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) + 8'(pin);
    tlp  = message(MSG_ROUTE_LOCAL, code, model.bridge_id(UPSTREAM_PORT), 8'h00);
    tlp.note = $sformatf("%s INT%s", level ? "Assert" : "Deassert", string'(8'h41 + 8'(pin)));
    intx_owed++;
    note(tlp.note);
    owe_upstream(tlp);
  endfunction

  function void clear_wires(int port);
    if (port_wires[port] != 0) begin
      note($sformatf("port %0d wires %b cleared", port, port_wires[port]));
      port_wires[port] = '0;
      update_wires();
    end
  endfunction

  // Wires of a port count only while it is in DL_Active, not contained, and its
  // bridge is out of reset
  function bit wires_live(int port);
    return model.port_active[port] && !model.contained[port] && !held(port) &&
           !model.bridges[port].secondary_reset();
  endfunction

  // DPC interrupt level from the error model, polled once a cycle
  function void poll();
    bit level;
    for (int port = 1; port < NUM_PORTS; port++) begin
      level = model.bridges[port].dpc_triggered() && model.bridges[port].regs[CFG_DPC_CTRL][19];
      if (model.contained[port]) clear_wires(port);
      if (level != dpc_level[port]) begin
        dpc_level[port] = level;
        evaluate(port);
      end
    end
  endfunction

  // ==========================================================================
  // Messages taken by the internal function
  // ==========================================================================
  function void message_in(int src, gsw_ref_tlp tlp);
    logic [7:0] code;
    code = tlp.msg_code();
    if (tlp.tc() != 0) return;
    if (src != UPSTREAM_PORT && code >= MSG_ASSERT_INTA && code <= MSG_DEASSERT_INTD) begin
      if (!wires_live(src)) begin
        note($sformatf("port %0d INTx message ignored", src));
        return;
      end
      port_wires[src][code[1:0]] = !code[2];
      note($sformatf("port %0d %s INT%s", src, code[2] ? "Deassert" : "Assert",
                     string'(8'h41 + 8'(code[1:0]))));
      update_wires();
    end else if (src != UPSTREAM_PORT && code == MSG_PME_TO_ACK) begin
      note($sformatf("port %0d PME_TO_Ack", src));
      if (pme_waiting[src]) begin
        pme_waiting[src] = 1'b0;
        pme_check();
      end
    end
  endfunction

  // PME_Turn_Off copied to every downstream port in DL_Active
  function void broadcast_in(gsw_ref_tlp tlp);
    if (tlp.msg_code() != MSG_PME_TURN_OFF || tlp.tc() != 0 || tlp.has_data()) return;
    pme_active  = 1'b1;
    pme_waiting = '0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      pme_waiting[port] = model.port_active[port];
    end
    note($sformatf("PME_Turn_Off, acks owed by %b", pme_waiting));
    pme_check();
  endfunction

  function void pme_check();
    gsw_ref_tlp tlp;
    if (!pme_active || pme_waiting != 0) return;
    pme_active = 1'b0;
    tlp = message(MSG_ROUTE_GATHER, MSG_PME_TO_ACK, model.bridge_id(UPSTREAM_PORT), 8'h00);
    tlp.note = "gathered PME_TO_Ack";
    pme_acks_owed++;
    note(tlp.note);
    owe_upstream(tlp);
  endfunction

  // ==========================================================================
  // Upstream TLPs of the switch
  // ==========================================================================
  function void owe_upstream(gsw_ref_tlp tlp);
    tlp.src       = SRC_INTERNAL;
    tlp.serial    = serial++;
    tlp.egress_vc = 0;
    if (!model.port_active[UPSTREAM_PORT]) begin
      tlp.optional = 1'b1;
    end
    sb.add(UPSTREAM_PORT, tlp);
  endfunction
endclass

function automatic void irq_define_regs(gsw_bridge bridge);
  if (irq_handle != null) begin
    irq_handle.define_regs(bridge);
  end else begin
    bridge.define_reg(MSI_CTL_DW,  32'h0180_0005, 32'h0071_0000);
    bridge.define_reg(MSI_MASK_DW, 32'h0000_0000, 32'h0000_0001);
    bridge.define_reg(MSI_PEND_DW, 32'h0000_0000, 32'h0000_0000);
  end
endfunction

function automatic bit irq_config_write(gsw_bridge bridge, int index, logic [3:0] byte_enable,
                                        logic [31:0] data);
  if (irq_handle == null) return 1'b0;
  return irq_handle.config_write(bridge, index, byte_enable, data);
endfunction

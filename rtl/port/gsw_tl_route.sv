// ============================================================================
// gsw_tl_route.sv : ingress route lookup, two stages
// ============================================================================

`include "gsw_assert.svh"

module gsw_tl_route
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_tl_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  route_table_t route_i,
  input  route_req_t   req_i,
  output route_rsp_t   rsp_o
);

  localparam logic                 FROM_UPSTREAM = PORT_ID == UPSTREAM_PORT;
  localparam logic [NUM_PORTS-1:0] SELF_MASK     = NUM_PORTS'(1) << PORT_ID;
  localparam logic [NUM_PORTS-1:0] DS_MASK       = ~(NUM_PORTS'(1) << UPSTREAM_PORT);

  function automatic port_id_t first_port(input logic [NUM_PORTS-1:0] hits);
    port_id_t port;
    logic     found;
    port  = '0;
    found = 1'b0;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      if (hits[index] && !found) begin
        port  = port_id_t'(index);
        found = 1'b1;
      end
    end
    return port;
  endfunction

  // ==========================================================================
  // Stage A: window, bus and TC compares per bridge
  // ==========================================================================
  route_req_t req_q;

  logic [NUM_PORTS-1:0] bus_valid;
  logic [NUM_PORTS-1:0] mem_hit;
  logic [NUM_PORTS-1:0] pref_hit;
  logic [NUM_PORTS-1:0] bus_hit;
  logic [NUM_PORTS-1:0] sec_hit;
  logic [NUM_PORTS-1:0] tc_vc1;
  logic [NUM_PORTS-1:0] tc_mapped;
  logic                 source_ok;
  logic                 device_zero;
  logic                 internal_device;
  logic                 function_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_i;
    end
  end

  // A bridge whose secondary bus is not above its primary bus is not yet
  // configured (reset gives 0, 0, 0) and claims no bus.
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      bus_valid[port] = route_i[port].sec_bus > route_i[port].pri_bus;
      mem_hit[port]   = req_q.addr[63:32] == '0
                     && req_q.addr[31:20] >= route_i[port].mem_base
                     && req_q.addr[31:20] <= route_i[port].mem_limit;
      pref_hit[port]  = req_q.addr[63:20] >= route_i[port].pref_base
                     && req_q.addr[63:20] <= route_i[port].pref_limit;
      bus_hit[port]   = bus_valid[port] && req_q.bus >= route_i[port].sec_bus
                     && req_q.bus <= route_i[port].sub_bus;
      sec_hit[port]   = bus_valid[port] && req_q.bus == route_i[port].sec_bus;
      tc_vc1[port]    = route_i[port].vc1_enable && route_i[port].vc1_tc_map[req_q.tc];
      tc_mapped[port] = tc_vc1[port] || route_i[port].vc0_tc_map[req_q.tc];
    end
    source_ok = req_q.source_bus >= route_i[PORT_ID].sec_bus
             && req_q.source_bus <= route_i[PORT_ID].sub_bus;

    // Configuration device and function, for the bridges on the internal bus
    // and for device 0 below a bridge without ARI forwarding
    device_zero     = req_q.device_num == '0;
    internal_device = req_q.device_num < 5'(NUM_DS_PORTS);
    function_zero   = req_q.function_num == '0;
  end

  // ==========================================================================
  // Stage B: destination
  // ==========================================================================
  // The enables and ACS controls are taken with the compares, so that stage B
  // decides on the same table as stage A.
  typedef struct packed {
    logic [NUM_PORTS-1:0] mem_enable;
    logic                 own_master;
    logic                 upstream_master;
    logic                 acs_src_valid;
    logic                 acs_trans_block;
    logic                 acs_req_redirect;
    logic                 acs_cpl_redirect;
    logic                 acs_upstream_fwd;
  } enables_t;

  enables_t             enables;
  enables_t             enables_q;
  logic                 valid_q;
  route_kind_e          kind_q;
  logic                 memory_q;
  logic                 completion_q;
  logic                 translated_q;
  logic                 relaxed_q;
  logic [NUM_PORTS-1:0] win_q;
  logic [NUM_PORTS-1:0] bus_hit_q;
  logic [NUM_PORTS-1:0] sec_hit_q;
  logic [NUM_PORTS-1:0] tc_vc1_q;
  logic [NUM_PORTS-1:0] tc_mapped_q;
  logic                 source_ok_q;
  logic                 device_zero_q;
  logic                 internal_device_q;
  logic                 function_zero_q;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      enables.mem_enable[port] = route_i[port].mem_enable;
    end
    enables.own_master       = route_i[PORT_ID].bus_master;
    enables.upstream_master  = route_i[UPSTREAM_PORT].bus_master;
    enables.acs_src_valid    = route_i[PORT_ID].acs_src_valid;
    enables.acs_trans_block  = route_i[PORT_ID].acs_trans_block;
    enables.acs_req_redirect = route_i[PORT_ID].acs_req_redirect;
    enables.acs_cpl_redirect = route_i[PORT_ID].acs_cpl_redirect;
    enables.acs_upstream_fwd = route_i[PORT_ID].acs_upstream_fwd;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q           <= 1'b0;
      kind_q            <= ROUTE_UNSUPP;
      memory_q          <= 1'b0;
      completion_q      <= 1'b0;
      translated_q      <= 1'b0;
      relaxed_q         <= 1'b0;
      win_q             <= '0;
      bus_hit_q         <= '0;
      sec_hit_q         <= '0;
      tc_vc1_q          <= '0;
      tc_mapped_q       <= '0;
      source_ok_q       <= 1'b0;
      device_zero_q     <= 1'b0;
      internal_device_q <= 1'b0;
      function_zero_q   <= 1'b0;
      enables_q         <= '0;
    end else begin
      valid_q           <= req_q.valid;
      kind_q            <= req_q.kind;
      memory_q          <= req_q.memory;
      completion_q      <= req_q.completion;
      translated_q      <= req_q.translated;
      relaxed_q         <= req_q.relaxed;
      win_q             <= mem_hit | pref_hit;
      bus_hit_q         <= bus_hit;
      sec_hit_q         <= sec_hit;
      tc_vc1_q          <= tc_vc1;
      tc_mapped_q       <= tc_mapped;
      source_ok_q       <= source_ok;
      device_zero_q     <= device_zero;
      internal_device_q <= internal_device;
      function_zero_q   <= function_zero;
      enables_q         <= enables;
    end
  end

  // Hit vectors
  logic [NUM_PORTS-1:0] ds_win;
  logic [NUM_PORTS-1:0] peer_bus;
  logic [NUM_PORTS-1:0] cfg_hit;
  port_id_t             win_port;
  logic                 own_win;
  logic                 own_bus;
  logic                 upstream_claim;
  logic                 internal_bus;
  logic                 below_switch;
  logic                 upstream_master;

  always_comb begin
    ds_win          = win_q & enables_q.mem_enable & DS_MASK;
    win_port        = first_port(ds_win);
    own_win         = |ds_win && win_port == port_id_t'(PORT_ID);
    peer_bus        = bus_hit_q & DS_MASK & ~SELF_MASK;
    cfg_hit         = (bus_hit_q | sec_hit_q) & DS_MASK;
    own_bus         = |(bus_hit_q & DS_MASK & SELF_MASK);
    upstream_claim  = win_q[UPSTREAM_PORT] && enables_q.mem_enable[UPSTREAM_PORT];
    internal_bus    = sec_hit_q[UPSTREAM_PORT];
    below_switch    = bus_hit_q[UPSTREAM_PORT];
    upstream_master = enables_q.upstream_master;
  end

  // Destination by routing method
  dest_id_t dest;
  logic     convert;
  logic     unsupported;
  logic     acs_violation;
  logic     unexpected;
  logic     redirect;

  always_comb begin
    dest          = dest_id_t'(INTERNAL_DEST);
    convert       = 1'b0;
    unsupported   = 1'b1;
    acs_violation = 1'b0;
    redirect      = 1'b0;

    case (kind_q)
      ROUTE_ADDR: begin
        if (FROM_UPSTREAM) begin
          if (upstream_claim && |ds_win) begin
            dest        = dest_id_t'(win_port);
            unsupported = 1'b0;
          end
        end else if (memory_q && !enables_q.own_master) begin
          unsupported = 1'b1;
        end else if (own_win) begin
          if (enables_q.acs_upstream_fwd && (!memory_q || upstream_master)) begin
            dest        = dest_id_t'(UPSTREAM_PORT);
            unsupported = 1'b0;
          end
        end else if (|ds_win) begin
          dest        = dest_id_t'(win_port);
          unsupported = 1'b0;
        end else if (win_q[UPSTREAM_PORT]) begin
          unsupported = 1'b1;
        end else if (!memory_q || upstream_master) begin
          dest        = dest_id_t'(UPSTREAM_PORT);
          unsupported = 1'b0;
        end
      end

      ROUTE_ID: begin
        if (|peer_bus) begin
          dest        = dest_id_t'(first_port(peer_bus));
          unsupported = 1'b0;
        end else if (internal_bus) begin
          unsupported = 1'b0;
        end else if (!FROM_UPSTREAM && !own_bus && !below_switch) begin
          dest        = dest_id_t'(UPSTREAM_PORT);
          unsupported = 1'b0;
        end else if (!FROM_UPSTREAM && own_bus && !completion_q
                     && enables_q.acs_upstream_fwd) begin
          dest        = dest_id_t'(UPSTREAM_PORT);
          unsupported = 1'b0;
        end
      end

      ROUTE_CFG0: begin
        unsupported = !FROM_UPSTREAM || !function_zero_q;
      end

      // A request for the internal bus stays Type 1, because the internal
      // completer takes every Type 0 request as one for the upstream bridge.
      ROUTE_CFG1: begin
        if (FROM_UPSTREAM) begin
          if (internal_bus) begin
            unsupported = !(internal_device_q && function_zero_q);
          end else if (|cfg_hit) begin
            if (sec_hit_q[first_port(cfg_hit)] && !device_zero_q) begin
              unsupported = 1'b1;
            end else begin
              dest        = dest_id_t'(first_port(cfg_hit));
              convert     = sec_hit_q[first_port(cfg_hit)];
              unsupported = 1'b0;
            end
          end
        end
      end

      ROUTE_UP: begin
        if (!FROM_UPSTREAM) begin
          dest        = dest_id_t'(UPSTREAM_PORT);
          unsupported = 1'b0;
        end
      end

      ROUTE_LOCAL: begin
        unsupported = 1'b0;
      end

      ROUTE_BCAST: begin
        unsupported = !FROM_UPSTREAM;
      end

      ROUTE_UNSUPP: begin
        unsupported = 1'b1;
      end

      default: begin
        unsupported = 1'b1;
      end
    endcase

    // Access control at a downstream port
    if (!FROM_UPSTREAM) begin
      if (!completion_q && ((enables_q.acs_src_valid && !source_ok_q)
                            || (enables_q.acs_trans_block && translated_q))) begin
        dest          = dest_id_t'(INTERNAL_DEST);
        convert       = 1'b0;
        unsupported   = 1'b0;
        acs_violation = 1'b1;
      end else if (!unsupported && dest != dest_id_t'(INTERNAL_DEST)
                   && dest != dest_id_t'(UPSTREAM_PORT)) begin
        redirect = completion_q ? (enables_q.acs_cpl_redirect && !relaxed_q)
                                : enables_q.acs_req_redirect;
        if (redirect) begin
          if (memory_q && !upstream_master) begin
            dest        = dest_id_t'(INTERNAL_DEST);
            unsupported = 1'b1;
          end else begin
            dest = dest_id_t'(UPSTREAM_PORT);
          end
        end
      end
    end

    if (dest == dest_id_t'(PORT_ID)) begin
      dest        = dest_id_t'(INTERNAL_DEST);
      convert     = 1'b0;
      unsupported = 1'b1;
    end

    // A completion has no requester to answer, so it is never an Unsupported Request
    unexpected = completion_q && dest == dest_id_t'(INTERNAL_DEST);
    if (completion_q) begin
      unsupported = 1'b0;
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  always_comb begin
    rsp_o               = '0;
    rsp_o.valid         = valid_q;
    rsp_o.dest          = dest;
    rsp_o.convert       = convert;
    rsp_o.unsupported   = unsupported;
    rsp_o.unexpected    = unexpected;
    rsp_o.acs_violation = acs_violation;
    if (dest == dest_id_t'(INTERNAL_DEST)) begin
      rsp_o.egr_vc     = '0;
      rsp_o.egr_mapped = 1'b1;
    end else begin
      rsp_o.egr_vc     = vc_id_t'(tc_vc1_q[port_id_t'(dest)]);
      rsp_o.egr_mapped = tc_mapped_q[port_id_t'(dest)];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `GSW_ASSERT(route_dest_in_range, rsp_o.valid |-> rsp_o.dest <= dest_id_t'(INTERNAL_DEST))
  `GSW_ASSERT(route_never_to_self, rsp_o.valid |-> rsp_o.dest != dest_id_t'(PORT_ID))
  `GSW_ASSERT(route_convert_only_cfg1, rsp_o.valid && rsp_o.convert |-> kind_q == ROUTE_CFG1)
  `GSW_ASSERT(route_one_error, rsp_o.valid |-> $onehot0({rsp_o.unsupported, rsp_o.unexpected,
                                                         rsp_o.acs_violation}))
  `GSW_ASSERT(route_error_internal, rsp_o.valid && (rsp_o.unsupported || rsp_o.unexpected
                                                    || rsp_o.acs_violation)
                                    |-> rsp_o.dest == dest_id_t'(INTERNAL_DEST))
  `GSW_ASSERT_KNOWN(route_valid_known, rsp_o.valid)

endmodule

// ============================================================================
// gsw_smoke.svh : link up, FC init, enumeration and one write
// ============================================================================

task automatic test_smoke();
  bit        ok;
  gsw_tlp    write;
  gsw_tlp    seen;
  string     diff;
  bit [31:0] value;
  int        target = 2;
  int        errors_before;

  // Links and FC init
  wait_links_active('1, 4000, ok);
  if (!ok) return;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (partners[port].init_hdr[0][cls] != INIT_HDR_CREDITS[0][cls] ||
          partners[port].init_data[0][cls] != INIT_DATA_CREDITS[0][cls]) begin
        tb_error($sformatf("port %0d VC0 class %0d InitFC %0d/%0d, expected %0d/%0d", port, cls,
                           partners[port].init_hdr[0][cls], partners[port].init_data[0][cls],
                           INIT_HDR_CREDITS[0][cls], INIT_DATA_CREDITS[0][cls]));
      end
    end
  end

  // Enumeration
  errors_before = error_count;
  enumerate_minimal();
  if (error_count != errors_before) return;
  host_cfg_read(target, CFG_BUS, value);
  if (value[23:0] != {port_bus(target), port_bus(target), INTERNAL_BUS}) begin
    tb_error($sformatf("port %0d bus numbers read back %08h", target, value));
  end

  // One write from the host to a downstream port
  write = tlp_mem_write(64'(port_window(target)) + 64'h40, pattern(16, 32'hA5A5_0000),
                        HOST_RID, 8'h00);
  partners[0].send(write);
  wait_rx(target, 2000, seen);
  if (seen == null) begin
    tb_error($sformatf("%s did not reach port %0d", write.sprint(), target));
  end else if (!write.compare(seen, diff)) begin
    tb_error($sformatf("port %0d: %s", target, diff));
  end

  // Nothing else anywhere, and every TLP acknowledged
  wait_cycles(200);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (partners[port].rx_q.size() != 0) begin
      tb_error($sformatf("port %0d received %s", port, partners[port].rx_q[0].sprint()));
    end
  end
  wait_partners_idle('1, 2000, ok);
  if (!ok) tb_error("partners still hold unacknowledged TLPs");

  // Management identifier
  axi_read('0, value);
  if (value != 32'h4753_5750) tb_error($sformatf("ID register %08h", value));
endtask

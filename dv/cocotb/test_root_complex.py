# ============================================================================
# test_root_complex.py : enumeration and memory traffic from a root complex
# ============================================================================

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer, with_timeout
from cocotbext.pcie.core import Device, MemoryEndpoint, RootComplex

from gsw_phy_link import PhyLink

CLOCK_PS = 2222
UPSTREAM = 0
ENDPOINT_PORTS = (2, 5)


class TestEndpoint(MemoryEndpoint):
    def __init__(self, index, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.vendor_id = 0x1234
        self.device_id = 0x0100 + index
        self.pcie_cap.max_payload_size_supported = 0x2
        self.add_mem_region(64 * 1024)
        self.add_prefetchable_mem_region(64 * 1024)


async def reset(dut):
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 5)


@cocotb.test()
async def root_complex(dut):
    """Enumerate the switch and two endpoints, then move data to, from and between them"""
    rng = random.Random(7)
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    await reset(dut)

    # Root complex on the upstream port, endpoints on two downstream ports
    rc = RootComplex()
    links = {UPSTREAM: PhyLink(dut, UPSTREAM)}
    rc.make_port().connect(links[UPSTREAM])

    endpoints = []
    for index, port in enumerate(ENDPOINT_PORTS):
        links[port] = PhyLink(dut, port)
        endpoint = TestEndpoint(index)
        device = Device(endpoint)
        device.connect(links[port])
        endpoints.append(endpoint)

    for link in links.values():
        link.start(dut.clk)

    if os.environ.get("GSW_DEBUG"):
        logging.getLogger("cocotb.pcie").setLevel(logging.DEBUG)
        logging.getLogger("cocotb.tb_cocotb").setLevel(logging.DEBUG)

    # Enumeration
    await with_timeout(rc.enumerate(), 2, "ms")
    tree = rc.host_bridge.to_str()
    dut._log.info("device tree:\n%s", tree)

    devices = [rc.find_device(endpoint.pcie_id) for endpoint in endpoints]
    for endpoint, device in zip(endpoints, devices):
        assert device is not None, f"endpoint {endpoint.device_id:04x} not enumerated"
        assert device.vendor_id == 0x1234 and device.device_id == endpoint.device_id
        await device.enable_device()
        await device.set_master()

    bars = [[device.bar_window[0], device.bar_window[1]] for device in devices]
    for device in devices:
        dut._log.info("endpoint %s: BAR0 %#x, BAR1 %#x", device.pcie_id,
                      device.bar_addr[0], device.bar_addr[1])

    # Root complex to each endpoint, both windows
    for endpoint_bars, endpoint in zip(bars, endpoints):
        for region, window in enumerate(endpoint_bars):
            for length in (4, 64, 256, 1024):
                offset = rng.randrange(0, 8192) & ~0x3
                data = bytes(rng.getrandbits(8) for _ in range(length))
                await window.write(offset, data)
                readback = await window.read(offset, length, timeout=20, timeout_unit="us")
                assert readback == data, f"read back differs at region {region} offset {offset:#x}"
                stored = endpoint.regions[region][offset:offset + length]
                assert bytes(stored) == data, "endpoint memory differs from what was written"

    # Endpoint to host memory
    host_addr, host_mem = rc.alloc_region(64 * 1024)
    for index, endpoint in enumerate(endpoints):
        data = bytes(rng.getrandbits(8) for _ in range(512))
        target = host_addr + 0x1000 * index
        await endpoint.mem_write(target, data)
        await Timer(4, "us")
        assert bytes(host_mem[0x1000 * index:0x1000 * index + 512]) == data, "host write differs"
        readback = await endpoint.mem_read(target, 512, timeout=20, timeout_unit="us")
        assert readback == data, "endpoint read of host memory differs"

    # Endpoint to endpoint
    for source, target in ((0, 1), (1, 0)):
        target_addr = devices[target].bar_addr[0]
        data = bytes(rng.getrandbits(8) for _ in range(256))
        offset = 0x2000 + 0x400 * source
        await endpoints[source].mem_write(target_addr + offset, data)
        await Timer(4, "us")
        stored = endpoints[target].regions[0][offset:offset + 256]
        assert bytes(stored) == data, "peer write differs"
        readback = await endpoints[source].mem_read(target_addr + offset, 256,
                                                    timeout=20, timeout_unit="us")
        assert readback == data, "peer read differs"

    for port, link in links.items():
        assert link.errors == 0, f"port {port}: framing or CRC errors seen"

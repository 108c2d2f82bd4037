# ============================================================================
# gsw_phy_link.py : data link packets to and from the switch's PHY beats
# ============================================================================

from collections import deque

import cocotb
from cocotb.triggers import Event, First, RisingEdge
from cocotbext.pcie.core.dllp import Dllp
from cocotbext.pcie.core.tlp import Tlp

LANES = 8
DLLP_SLOTS = 4
LINK_RATE = 7.88 / 14.4


def _reflected_table(poly):
    table = []
    for byte in range(256):
        reg = byte
        for _ in range(8):
            reg = (reg >> 1) ^ poly if reg & 1 else reg >> 1
        table.append(reg)
    return table


# 04C11DB7 and 100B with their bits reversed, so each byte is fed from bit 0
LCRC_TABLE = _reflected_table(0xEDB88320)
DLLP_TABLE = _reflected_table(0xD008)


def lcrc(dwords):
    """LCRC DW over bits 15:0 of the sequence DW and the TLP DWs"""
    data = (dwords[0] & 0xFFFF).to_bytes(2, "big")
    data += b"".join(dword.to_bytes(4, "big") for dword in dwords[1:])
    reg = 0xFFFFFFFF
    for byte in data:
        reg = (reg >> 8) ^ LCRC_TABLE[(reg ^ byte) & 0xFF]
    return int.from_bytes((~reg & 0xFFFFFFFF).to_bytes(4, "little"), "big")


def dllp_crc(body):
    """Bits 15:0 of the DLLP's CRC lane, byte 4 in bits 15:8"""
    reg = 0xFFFF
    for byte in body.to_bytes(4, "big"):
        reg = (reg >> 8) ^ DLLP_TABLE[(reg ^ byte) & 0xFF]
    return int.from_bytes((~reg & 0xFFFF).to_bytes(2, "little"), "big")


# Worked examples of the interface specification
if (lcrc([0x0, 0x40000001, 0x0000000F, 0x10000000, 0x12345678]) != 0x4CCFBC5C
        or dllp_crc(0x40100200) != 0x840D):
    raise RuntimeError("LCRC or DLLP CRC does not match the worked examples")


class Beat:
    def __init__(self):
        self.start = False
        self.end = False
        self.end_lane = 0
        self.dllp = 0
        self.lanes = [0] * LANES

    def data(self):
        value = 0
        for lane, dword in enumerate(self.lanes):
            value |= dword << (32 * lane)
        return value


class PhyLink:
    """Stands in for a simulated port's link partner and talks to one switch port.

    The simulated device keeps its own data link layer (sequence numbers, Ack,
    flow control). This object only frames its packets onto the switch's beat
    interface and parses the beats the switch sends back.
    """

    def __init__(self, dut, port):
        self.dut = dut
        self.port = port
        self.log = dut._log
        self.other = None
        self.max_link_speed = 4
        self.max_link_width = 4
        self.port_delay = 0
        self.rx_beats = deque()
        self.pending_dllps = deque()
        self.rx_credit = 0.0
        self.tx_dwords = None
        self.errors = 0

        self.rx_valid = getattr(dut, f"p{port}_rx_valid")
        self.rx_start = getattr(dut, f"p{port}_rx_start")
        self.rx_end = getattr(dut, f"p{port}_rx_end")
        self.rx_end_lane = getattr(dut, f"p{port}_rx_end_lane")
        self.rx_dllp = getattr(dut, f"p{port}_rx_dllp")
        self.rx_data = getattr(dut, f"p{port}_rx_data")
        self.link_en = getattr(dut, f"p{port}_link_en")
        self.tx_valid = getattr(dut, f"p{port}_tx_valid")
        self.tx_fire = getattr(dut, f"p{port}_tx_fire")
        self.tx_start = getattr(dut, f"p{port}_tx_start")
        self.tx_end = getattr(dut, f"p{port}_tx_end")
        self.tx_end_lane = getattr(dut, f"p{port}_tx_end_lane")
        self.tx_nullify = getattr(dut, f"p{port}_tx_nullify")
        self.tx_dllp = getattr(dut, f"p{port}_tx_dllp")
        self.tx_data = getattr(dut, f"p{port}_tx_data")
        self.rx_event = Event()
        self.rx_driven = True

    # ------------------------------------------------------------------------
    # Peer of the simulated port
    # ------------------------------------------------------------------------
    def connect(self, port):
        port._connect_int(self)
        self.other = port

    async def ext_recv(self, pkt):
        if isinstance(pkt, Dllp):
            body = int.from_bytes(pkt.pack(), "big")
            self.pending_dllps.append((body, dllp_crc(body)))
            self.rx_event.set()
            return

        payload = pkt.pack()
        dwords = [pkt.seq & 0xFFF]
        dwords += [int.from_bytes(payload[i:i + 4], "big") for i in range(0, len(payload), 4)]
        dwords.append(lcrc(dwords))

        for first in range(0, len(dwords), LANES):
            beat = Beat()
            chunk = dwords[first:first + LANES]
            beat.start = first == 0
            beat.lanes[:len(chunk)] = chunk
            if first + LANES >= len(dwords):
                beat.end = True
                beat.end_lane = len(chunk) - 1
            self.rx_beats.append(beat)
        self.rx_event.set()

    # ------------------------------------------------------------------------
    # Beats
    # ------------------------------------------------------------------------
    def start(self, clock):
        self.clock = clock
        cocotb.start_soon(self._run())

    def _next_rx_beat(self):
        # TLP beats first; DLLPs fill a beat of their own, or the slots after
        # a TLP's last lane
        if self.rx_beats:
            beat = self.rx_beats.popleft()
            if beat.end:
                first_slot = beat.end_lane // 2 + 1
                for slot in range(first_slot, DLLP_SLOTS):
                    if not self.pending_dllps:
                        break
                    self._place_dllp(beat, slot)
            return beat
        if self.pending_dllps:
            beat = Beat()
            for slot in range(DLLP_SLOTS):
                if not self.pending_dllps:
                    break
                self._place_dllp(beat, slot)
            return beat
        return None

    def _place_dllp(self, beat, slot):
        body, crc = self.pending_dllps.popleft()
        beat.lanes[2 * slot] = body
        beat.lanes[2 * slot + 1] = crc
        beat.dllp |= 1 << slot

    async def _run(self):
        edge = RisingEdge(self.clock)
        self.link_en.value = 1
        while True:
            await edge

            if int(self.tx_fire.value):
                await self._take_beat()

            beat = None
            self.rx_credit = min(self.rx_credit + LINK_RATE, 1.0)
            if self.rx_credit >= 1.0 and (self.rx_beats or self.pending_dllps):
                beat = self._next_rx_beat()
                self.rx_credit -= 1.0
            self._drive(beat)

            # Sleep through idle stretches, once the last beat has been taken
            if (beat is None and not self.rx_beats and not self.pending_dllps
                    and not int(self.tx_valid.value)):
                self.rx_event.clear()
                await First(RisingEdge(self.tx_valid), self.rx_event.wait())
                self.rx_credit = 1.0

    def _drive(self, beat):
        if beat is None:
            if self.rx_driven:
                self.rx_valid.value = 0
                self.rx_start.value = 0
                self.rx_end.value = 0
                self.rx_dllp.value = 0
                self.rx_driven = False
            return
        self.rx_valid.value = 1
        self.rx_start.value = int(beat.start)
        self.rx_end.value = int(beat.end)
        self.rx_end_lane.value = beat.end_lane
        self.rx_dllp.value = beat.dllp
        self.rx_data.value = beat.data()
        self.rx_driven = True

    async def _take_beat(self):
        data = int(self.tx_data.value)
        lanes = [(data >> (32 * lane)) & 0xFFFFFFFF for lane in range(LANES)]
        dllp_valid = int(self.tx_dllp.value)
        packets = []

        if int(self.tx_start.value):
            self.tx_dwords = []
        if self.tx_dwords is not None:
            last = int(self.tx_end_lane.value) if int(self.tx_end.value) else LANES - 1
            self.tx_dwords += lanes[:last + 1]
            if int(self.tx_end.value):
                packet = self._tlp_from_dwords(self.tx_dwords, int(self.tx_nullify.value))
                if packet is not None:
                    packets.append(packet)
                self.tx_dwords = None

        for slot in range(DLLP_SLOTS):
            if dllp_valid >> slot & 1:
                body = lanes[2 * slot]
                crc = lanes[2 * slot + 1] & 0xFFFF
                if crc != dllp_crc(body):
                    self.log.error("port %d: DLLP %08x with a bad CRC", self.port, body)
                    self.errors += 1
                    continue
                packets.append(Dllp.unpack(body.to_bytes(4, "big")))

        for packet in packets:
            self.log.debug("port %d: from switch %r", self.port, packet)
            await self.other.ext_recv(packet)

    def _tlp_from_dwords(self, dwords, nullified):
        crc = lcrc(dwords[:-1])
        if nullified:
            if dwords[-1] != crc ^ 0xFFFFFFFF:
                self.log.error("port %d: nullified TLP without the inverted LCRC", self.port)
                self.errors += 1
            return None
        if dwords[-1] != crc:
            self.log.error("port %d: TLP with a bad LCRC", self.port)
            self.errors += 1
            return None
        payload = b"".join(dword.to_bytes(4, "big") for dword in dwords[1:-1])
        tlp = Tlp.unpack(payload)
        tlp.seq = dwords[0] & 0xFFF
        return tlp

.. ============================================================================
.. registers.rst : management registers and bridge configuration space
.. ============================================================================

===========
4 Registers
===========

4.1 Management Interface
========================

The switch is managed through a 32-bit AXI4-Lite slave with a 16-bit byte address.
Every register is one aligned 32-bit word. Address bits 1:0 are ignored, and the
write strobes select the bytes of a register that a write changes. The address space
holds three regions.

The regions of the management address space are listed below.

=================  ==========================================================
Address            Region
=================  ==========================================================
0x0000 to 0x00FF   Global registers (section 4.2)
0x1000 to 0x17FF   Port registers, 0x100 bytes per port (section 4.3)
0x8000 to 0xFFFF   Configuration space window, 0x1000 bytes per bridge
                   (section 4.4)
=================  ==========================================================

An access to an address that no table below names completes with SLVERR. Read data
is then zero and a write changes nothing. Every named register, and every offset of
the configuration space window, completes with OKAY. A write to a read-only register
or field is accepted with OKAY and ignored.

4.1.1 Handshakes
----------------

The slave accepts one write and one read at a time, and the two proceed
independently. AWREADY and WREADY are asserted together for one cycle, in the cycle
after both AWVALID and WVALID are seen high. BVALID is asserted two cycles after
that handshake and stays high until BREADY. ARREADY is asserted for one cycle, in
the cycle after ARVALID is seen high, and RVALID is asserted two cycles after that
handshake. A new address is not accepted while the response of the previous access
of the same kind is pending.

No ready is asserted while reset is asserted or before the cycle that section 3.2
of :doc:`interface` gives, and an access presented earlier is accepted in that cycle
and completes normally.

A read returns the register value after every write whose write handshake took place
before the read address handshake.

4.1.2 Reset
-----------

Every management register and counter returns to its reset value on a core reset.
The configuration space of the bridges is also reset by the events in section 4.4.7,
which leave the registers of sections 4.2 and 4.3 unchanged.

4.2 Global Registers
====================

The global registers hold the identification, the data link timer limits, the
summary of the port states and the counters of the internal function.

=======  ================  ======  ===========  =============================================
Offset   Name              Access  Reset        Description
=======  ================  ======  ===========  =============================================
0x0000   ID                RO      0x47535750   Block identifier
0x0004   VERSION           RO      0x00010000   Bits 31:16 major, bits 15:0 minor revision
0x0008   SCRATCH           RW      0x00000000   Software scratch register
0x000C   LINK_SUMMARY      RO      0x00000000   Four bits per port (table below)
0x0010   ACKNAK_LIMIT      RW      0x00000064   Bits 15:0, AckNak latency limit in cycles
0x0014   REPLAY_LIMIT      RW      0x0000012C   Bits 15:0, replay timer limit in cycles
0x0018   UPDATEFC_LIMIT    RW      0x000000C8   Bits 15:0, UpdateFC timer limit in cycles
0x001C   COUNTER_CLEAR     WO      0x00000000   Writing 1 to bit 0 clears every counter
0x0020   INT_CFG_CPL       RO      0x00000000   Configuration requests completed with SC
0x0024   INT_UR_CPL        RO      0x00000000   Completions sent with status UR
0x0028   INT_POSTED_DROP   RO      0x00000000   Posted requests dropped by the internal completer
0x002C   INT_CPL_DROP      RO      0x00000000   Completions dropped by the internal function
0x0030   INT_MSG_BCAST     RO      0x00000000   Broadcast messages accepted
0x0034   INT_MSG_INTX      RO      0x00000000   Assert_INTx and Deassert_INTx messages accepted
0x0038   INT_MSG_ERR       RO      0x00000000   ERR_COR, ERR_NONFATAL and ERR_FATAL accepted
0x003C   INT_MSG_OTHER     RO      0x00000000   Other messages accepted and discarded
0x0040   INT_CA_CPL        RO      0x00000000   Completions sent with status CA
0x0044   INT_MSG_DROP      RO      0x00000000   Messages discarded as unsupported or malformed
0x0048   INT_BCAST_DROP    RO      0x00000000   Broadcast copies not sent
0x004C   INT_ERR_FWD_DROP  RO      0x00000000   ERR messages received and not forwarded
0x0050   INT_UP_DROP       RO      0x00000000   Switch-generated messages discarded on port 0
=======  ================  ======  ===========  =============================================

The timer limits apply to all eight ports. Bits 31:16 of the three limit registers
read as zero. UPDATEFC_LIMIT must not be written with 0. COUNTER_CLEAR reads as zero.

LINK_SUMMARY holds the four bits below for port *p* at bits 4\ *p*\ +3 to 4\ *p*.

=====  ==========  ==========================================
Bit    Field       Description
=====  ==========  ==========================================
1:0    DL_STATE    0 DL_Inactive, 1 DL_Init, 2 DL_Active
2      LINK_UP     LinkUp from the PHY
3      reserved    Reads as zero
=====  ==========  ==========================================

4.2.1 Counters
--------------

Every counter in this document is 32 bits wide, counts up and wraps from 0xFFFFFFFF
to zero. A counter shows an event two cycles after the event is flagged. Counters
are cleared by core reset and by COUNTER_CLEAR. Events flagged in the cycle of the
write handshake to COUNTER_CLEAR and in the cycle after it are not counted.

The internal function counts as follows. INT_CFG_CPL counts configuration requests
that completed with Successful Completion, reads and writes alike. INT_UR_CPL counts
every Unsupported Request completion that the internal completer generates, and
INT_CA_CPL every Completer Abort completion. INT_POSTED_DROP counts posted requests
other than messages that reach the internal completer, whatever the reason, and
messages that fail an access control check, which no message counter counts.
INT_CPL_DROP
counts completions routed to the internal function, and generated completions
discarded because their port left DL_Active before they were sent.

Every other message that reaches the internal function is counted once, in
INT_MSG_BCAST, INT_MSG_INTX, INT_MSG_ERR, INT_MSG_OTHER or INT_MSG_DROP, by the
rules of section 3.13.1 of :doc:`interface`. INT_BCAST_DROP counts one for every
downstream port that gets no copy of a broadcast message because it is not in
DL_Active, and one for every copy discarded from its queue because its port left
DL_Active. INT_ERR_FWD_DROP counts ERR messages from ports 1 to 7 that the error
units do not forward upstream because SERR# Enable of their bridge or of bridge 0
is clear, or because the forward queue is full. INT_UP_DROP counts the
switch-generated messages for port 0 (ERR, PME_TO_Ack, INTx and MSI) discarded
because port 0 was not in DL_Active. Several events of one counter in a cycle add
together.

4.3 Port Registers
==================

Port *p* (0 to 7) has a block of registers at 0x1000 + 0x100 × *p*. Port 0 is the
upstream port.

=======  ==============  ======  ===========  ===============================================
Offset   Name            Access  Reset        Description
=======  ==============  ======  ===========  ===============================================
0x00     PORT_STATUS     RO      0x00000000   Port state (table below)
0x04     VC_ARB          RW      0x00001100   VC arbitration of the port's egress
0x08     PORT_ARB        RW      0x11111111   Source slot weights of the port's egress
0x40     TLP_RX          RO      0x00000000   TLPs received
0x44     TLP_TX          RO      0x00000000   TLPs transmitted
0x48     BYTES_RX        RO      0x00000000   TLP bytes received
0x4C     BYTES_TX        RO      0x00000000   TLP bytes transmitted
0x50     NAK_RX          RO      0x00000000   NAK DLLPs received
0x54     NAK_TX          RO      0x00000000   NAK DLLPs sent
0x58     REPLAY          RO      0x00000000   Replays initiated
0x60     STALL_PH        RO      0x00000000   Cycles stalled on posted header credits
0x64     STALL_PD        RO      0x00000000   Cycles stalled on posted data credits
0x68     STALL_NPH       RO      0x00000000   Cycles stalled on non-posted header credits
0x6C     STALL_NPD       RO      0x00000000   Cycles stalled on non-posted data credits
0x70     STALL_CPLH      RO      0x00000000   Cycles stalled on completion header credits
0x74     STALL_CPLD      RO      0x00000000   Cycles stalled on completion data credits
0x78     POSTED_DROP     RO      0x00000000   Posted requests dropped at this port
0x7C     CPL_DROP        RO      0x00000000   Completions dropped at this port
0x80     WRITE_WAIT      RO      0x00000000   Cycles a buffer write of this port waited
=======  ==============  ======  ===========  ===============================================

The counters follow section 4.2.1. The events of the port slice are given in
section 3.8.1 of :doc:`interface`, and those of the buffer slice define the stall,
drop and WRITE_WAIT counters. A counter adds one per cycle in which its event is
flagged, and a byte counter adds the number of bytes reported in that cycle. The
byte counters count prefix, header, payload and digest bytes, not the sequence
number or the LCRC.

TLP_RX and BYTES_RX count the TLPs that the receive data link layer accepts, malformed
TLPs included, so duplicates, nullified TLPs and TLPs with a bad LCRC are not counted.
BYTES_RX adds the bytes of a TLP in the cycle in which TLP_RX counts that TLP. A
received TLP of more than 256 beats, which is always malformed, adds to BYTES_RX as if
its last beat were its 256th.

TLP_TX and BYTES_TX count the same sends. A TLP is counted once, when the transmit
data link layer commits its last beat to the replay store (section 3.8.1 of
:doc:`interface`), and BYTES_TX adds its bytes in the cycle in which TLP_TX counts
it. A send that the transmit transaction layer ends nullified, a cut-through TLP
whose received copy failed or an underrun (sections 3.6.5 and 3.6.6 of
:doc:`interface`), is not committed and adds to neither counter. A TLP that the
data link layer replays after a Nak or a replay timer expiry is not counted again,
and REPLAY counts the replay. A committed TLP that is lost in the transmit path
before the PHY takes it, at a LinkUp fall, on leaving DL_Active or when a hold
closes it nullified, stays counted.

REPLAY counts a replay timer expiry as a replay, and Replay Timer Timeout is logged,
even when an Ack then purges every TLP before one is resent.

PORT_STATUS has the fields below.

=====  ==============  ========================================================
Bit    Field           Description
=====  ==============  ========================================================
1:0    DL_STATE        0 DL_Inactive, 1 DL_Init, 2 DL_Active
2      LINK_UP         LinkUp from the PHY
4      VC0_READY       VC0 flow control initialization done
5      VC1_READY       VC1 flow control initialization done
8      LINK_DISABLE    The port is holding its link disabled
9      CONTAINED       The port is contained (section 3.11.3 of :doc:`interface`)
12     PRESENCE        Slot presence detect input (downstream ports only)
13     POWER_GOOD      Slot power good input (downstream ports only)
14     POWER_FAULT     Slot power fault input (downstream ports only)
=====  ==============  ========================================================

VC_ARB has the fields below. A weight of *w* lets the winner keep the grant for up to
*w* + 1 consecutive grants.

=====  ==========  =============================================================
Bit    Field       Description
=====  ==========  =============================================================
0      VC_WRR      0 strict priority with VC1 first, 1 weighted round robin
11:8   VC0_WEIGHT  Weight of VC0 in weighted round robin
15:12  VC1_WEIGHT  Weight of VC1 in weighted round robin
=====  ==========  =============================================================

PORT_ARB holds the weight of source slot *s* (0 to 7) at bits 4\ *s*\ +3 to 4\ *s*.
Slot *s* carries the TLPs from ingress port *s*, and slot *p* of port *p* carries the
internal TLP source.

4.4 Configuration Space
=======================

The switch contains eight virtual PCI-to-PCI bridges. Bridge 0 belongs to the
upstream port and sits on the upstream link. Bridges 1 to 7 belong to ports 1 to 7
and sit at devices 0 to 6 of the internal bus, whose number is the secondary bus
number of bridge 0. Each bridge has a Type 1 header and implements function 0 only.

The configuration space of bridge *b* is reachable by TLP and through the management
window at 0x8000 + 0x1000 × *b* + *offset*. In the 4 KiB of every bridge, registers
that are not listed read as zero and ignore writes.

4.4.1 Identification
--------------------

The identification values are module parameters. Their defaults are listed below.

===============  ==========  ============================================
Parameter        Default     Register
===============  ==========  ============================================
VENDOR_ID        0x5357      Vendor ID of every bridge
DEVICE_ID        0x0808      Device ID of every bridge
REVISION_ID      0x01        Revision ID of every bridge
===============  ==========  ============================================

4.4.2 Type 1 Header
-------------------

The header has no I/O window, no BARs and no expansion ROM. Fields are given as the
bits of the 32-bit word at each offset. Bits not listed read as zero.

======  ======  ==============================  ======  ==========
Offset  Bits    Field                           Access  Reset
======  ======  ==============================  ======  ==========
0x00    15:0    Vendor ID                       RO      VENDOR_ID
0x00    31:16   Device ID                       RO      DEVICE_ID
0x04    1       Memory Space Enable             RW      0
0x04    2       Bus Master Enable               RW      0
0x04    6       Parity Error Response           RW      0
0x04    8       SERR# Enable                    RW      0
0x04    10      Interrupt Disable               RW      0
0x04    20      Capabilities List               RO      1
0x08    7:0     Revision ID                     RO      REVISION_ID
0x08    31:8    Class Code                      RO      0x060400
0x0C    7:0     Cache Line Size                 RW      0x00
0x0C    23:16   Header Type                     RO      0x01
0x18    7:0     Primary Bus Number              RW      0x00
0x18    15:8    Secondary Bus Number            RW      0x00
0x18    23:16   Subordinate Bus Number          RW      0x00
0x20    15:4    Memory Base, address 31:20      RW      0xFFF
0x20    31:20   Memory Limit, address 31:20     RW      0x000
0x24    3:0     Prefetchable Base, 64-bit       RO      0x1
0x24    15:4    Prefetchable Base 31:20         RW      0xFFF
0x24    19:16   Prefetchable Limit, 64-bit      RO      0x1
0x24    31:20   Prefetchable Limit 31:20        RW      0x000
0x28    31:0    Prefetchable Base Upper 32      RW      0x00000000
0x2C    31:0    Prefetchable Limit Upper 32     RW      0x00000000
0x34    7:0     Capabilities Pointer            RO      0x40
0x3C    7:0     Interrupt Line                  RW      0x00
0x3C    15:8    Interrupt Pin                   RO      0x01
0x3C    16      Parity Error Response (BC)      RW      0
0x3C    17      SERR# Enable (BC)               RW      0
0x3C    22      Secondary Bus Reset (BC)        RW      0
======  ======  ==============================  ======  ==========

The reset values of the base and limit fields leave both windows closed (base above
limit). Memory Space Enable and Bus Master Enable are exported to the ports with the
bus numbers and windows.

4.4.3 PCI Express Capability
----------------------------

The PCI Express capability (version 2) is placed at 0x40. Bridge 0 reports the
Upstream Port of a Switch (type 0x5), and bridges 1 to 7 report the Downstream Port
of a Switch (type 0x6) with a slot. The slot registers at 0x54 and 0x58 are given in
section 4.4.3.1 and read as zero on bridge 0.

======  ======  ======================================  ======  ===========
Offset  Bits    Field                                   Access  Reset
======  ======  ======================================  ======  ===========
0x40    7:0     Capability ID                           RO      0x10
0x40    15:8    Next Capability Pointer                 RO      0x80
0x40    19:16   Capability Version                      RO      0x2
0x40    23:20   Device/Port Type                        RO      0x5 or 0x6
0x40    24      Slot Implemented                        RO      0 or 1
0x44    2:0     Max Payload Size Supported (512 B)      RO      0x2
0x44    15      Role-Based Error Reporting              RO      1
0x48    0       Correctable Error Reporting Enable      RW      0
0x48    1       Non-Fatal Error Reporting Enable        RW      0
0x48    2       Fatal Error Reporting Enable            RW      0
0x48    3       Unsupported Request Reporting Enable    RW      0
0x48    4       Enable Relaxed Ordering                 RW      1
0x48    7:5     Max Payload Size                        RW      0x0
0x48    11      Enable No Snoop                         RW      1
0x48    14:12   Max Read Request Size                   RW      0x2
0x4C    3:0     Max Link Speed (16.0 GT/s)              RO      0x4
0x4C    9:4     Maximum Link Width                      RO      0x04
0x4C    19      Surprise Down Error Reporting Capable   RO      note 3
0x4C    20      Data Link Layer Link Active Reporting   RO      1
0x4C    31:24   Port Number                             RO      *p*
0x50    4       Link Disable (bridges 1 to 7)           RW      0
0x50    6       Common Clock Configuration              RW      0
0x50    7       Extended Synch                          RW      0
0x50    19:16   Current Link Speed                      RO      0x4
0x50    25:20   Negotiated Link Width                   RO      note 1
0x50    29      Data Link Layer Link Active             RO      note 2
0x6C    7:1     Supported Link Speeds Vector            RO      0x0F
0x70    3:0     Target Link Speed                       RW      0x4
======  ======  ======================================  ======  ===========

Notes on the table:

1. Negotiated Link Width reads 0x04 while LinkUp is high and zero otherwise.
2. Data Link Layer Link Active reads 1 while the port is in DL_Active.
3. Surprise Down Error Reporting Capable reads 1 on bridges 1 to 7 and 0 on bridge 0.

4.4.3.1 Slot Registers
~~~~~~~~~~~~~~~~~~~~~~

Bridges 1 to 7 each control the slot of their port through the Slot Capabilities,
Slot Control and Slot Status registers. The slot has an attention button, a power
controller and both indicators, supports Command Completed, and has no MRL sensor and
no electromechanical interlock. The behaviour behind these registers is given in
section 3.12 of :doc:`interface`.

Slot Capabilities describes the slot as listed below. Its other bits read as zero.

======  ======  ======================================  ======  ===========
Offset  Bits    Field                                   Access  Reset
======  ======  ======================================  ======  ===========
0x54    0       Attention Button Present                RO      1
0x54    1       Power Controller Present                RO      1
0x54    3       Attention Indicator Present             RO      1
0x54    4       Power Indicator Present                 RO      1
0x54    6       Hot-Plug Capable                        RO      1
0x54    18      No Command Completed Support            RO      0
0x54    31:19   Physical Slot Number                    RO      *p*
======  ======  ======================================  ======  ===========

Slot Control occupies bits 15:0 and Slot Status bits 31:16 of the word at 0x58, with
the fields below. Bits not listed read as zero and ignore writes.

======  ======  ======================================  ======  ===========
Offset  Bits    Field                                   Access  Reset
======  ======  ======================================  ======  ===========
0x58    0       Attention Button Pressed Enable         RW      0
0x58    1       Power Fault Detected Enable             RW      0
0x58    3       Presence Detect Changed Enable          RW      0
0x58    4       Command Completed Interrupt Enable      RW      0
0x58    5       Hot-Plug Interrupt Enable               RW      0
0x58    7:6     Attention Indicator Control             RWS     0x3
0x58    9:8     Power Indicator Control                 RWS     0x3
0x58    10      Power Controller Control                RWS     0
0x58    12      DLL State Changed Enable                RW      0
0x58    16      Attention Button Pressed                RW1C    0
0x58    17      Power Fault Detected                    RW1C    0
0x58    19      Presence Detect Changed                 RW1C    0
0x58    20      Command Completed                       RW1C    0
0x58    22      Presence Detect State                   RO      note 1
0x58    24      Data Link Layer State Changed           RW1C    0
======  ======  ======================================  ======  ===========

Notes on the table:

1. Presence Detect State reads the synchronized presence input of the slot.

The fields marked RWS keep their values through the configuration resets of section
4.4.7 and return to their reset values only on a core reset, so that a hot reset
does not remove power from a slot. Power Controller Control is also set to 1 by
hardware whenever the slot turns off, for example after a power fault. Any write
that enables byte 0 or byte 1 of 0x58 is a hot-plug command, and a write that
enables only bytes 2 and 3 clears status bits without issuing a command.

4.4.4 MSI Capability
--------------------

The MSI capability is placed at 0x80 and is the last entry of the capability list.
It supports 64-bit addresses and one vector with per-vector masking. Multiple Message
Enable is stored but has no effect, and the Message Data is sent unchanged. The
rules for sending a message are given in section 3.12.5 of :doc:`interface`.

======  ======  ==============================  ======  ===========
Offset  Bits    Field                           Access  Reset
======  ======  ==============================  ======  ===========
0x80    7:0     Capability ID                   RO      0x05
0x80    15:8    Next Capability Pointer         RO      0x00
0x80    16      MSI Enable                      RW      0
0x80    19:17   Multiple Message Capable        RO      0x0
0x80    22:20   Multiple Message Enable         RW      0x0
0x80    23      64-bit Address Capable          RO      1
0x80    24      Per-Vector Masking Capable      RO      1
0x84    31:2    Message Address 31:2            RW      0
0x88    31:0    Message Upper Address           RW      0x00000000
0x8C    15:0    Message Data                    RW      0x0000
0x90    0       Mask Bit of vector 0            RW      0
0x94    0       Pending Bit of vector 0         RO      0
======  ======  ==============================  ======  ===========

Bits 1:0 of 0x84, bits 31:16 of 0x8C and bits 31:1 of 0x90 and 0x94 read as zero
and ignore writes.

4.4.5 Virtual Channel Capability
--------------------------------

The VC capability is the first entry of extended space at 0x100 and describes two
VCs. VC0 is always enabled and TC0 is always mapped to it. The ports take the TC/VC
maps and VC1 Enable from these registers. Software must not map one TC to both VCs,
because the hardware does not check it.

=======  ======  ==============================  ======  ===========
Offset   Bits    Field                           Access  Reset
=======  ======  ==============================  ======  ===========
0x100    15:0    Extended Capability ID          RO      0x0002
0x100    19:16   Capability Version              RO      0x1
0x100    31:20   Next Capability Offset          RO      0x140
0x104    2:0     Extended VC Count               RO      0x1
0x110    7:0     VC0 Port Arb Capability         RO      0x01
0x114    0       VC0 TC/VC Map, TC0              RO      1
0x114    7:1     VC0 TC/VC Map, TC7 to TC1       RW      0x7F
0x114    26:24   VC0 VC ID                       RO      0x0
0x114    31      VC0 VC Enable                   RO      1
0x118    17      VC0 VC Negotiation Pending      RO      note 1
0x11C    7:0     VC1 Port Arb Capability         RO      0x01
0x120    0       VC1 TC/VC Map, TC0              RO      0
0x120    7:1     VC1 TC/VC Map, TC7 to TC1       RW      0x00
0x120    26:24   VC1 VC ID                       RO      0x1
0x120    31      VC1 VC Enable                   RW      0
0x124    17      VC1 VC Negotiation Pending      RO      note 2
=======  ======  ==============================  ======  ===========

Notes on the table:

1. VC0 VC Negotiation Pending reads 1 until the port has finished flow control
   initialization of VC0.
2. VC1 VC Negotiation Pending reads 1 while VC1 Enable is set and the port has not
   finished flow control initialization of VC1.

4.4.6 Error Capabilities
------------------------

The AER capability is placed at 0x140 on every bridge. The ACS capability at 0x180
and the DPC capability at 0x1A0 exist on bridges 1 to 7 only, and offsets 0x180 to
0x1FF read as zero on bridge 0. Their behaviour is given in section 3.11 of
:doc:`interface`. Access types ending in S are sticky, so these fields keep their
values through the resets of section 4.4.7 and are cleared only by a core reset.

4.4.6.1 Advanced Error Reporting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AER capability has the registers of a switch port and no root port registers.
Its layout is listed below.

======  ======  ======================================  ======  ===========
Offset  Bits    Field                                   Access  Reset
======  ======  ======================================  ======  ===========
0x140   15:0    Extended Capability ID                  RO      0x0001
0x140   19:16   Capability Version                      RO      0x2
0x140   31:20   Next Capability Offset                  RO      note 1
0x144   31:0    Uncorrectable Error Status              RW1CS   0x00000000
0x148   31:0    Uncorrectable Error Mask                RWS     0x00000000
0x14C   31:0    Uncorrectable Error Severity            RWS     note 2
0x150   31:0    Correctable Error Status                RW1CS   0x00000000
0x154   31:0    Correctable Error Mask                  RWS     0x00002000
0x158   4:0     First Error Pointer                     ROS     0x00
0x15C   31:0    Header Log DW 0                         ROS     0x00000000
0x160   31:0    Header Log DW 1                         ROS     0x00000000
0x164   31:0    Header Log DW 2                         ROS     0x00000000
0x168   31:0    Header Log DW 3                         ROS     0x00000000
======  ======  ======================================  ======  ===========

Notes on the table:

1. The Next Capability Offset is 0x180 on bridges 1 to 7 and 0x000 on bridge 0.
2. The Severity register resets to 0x00062030 on bridges 1 to 7 and to 0x00062010
   on bridge 0.

The three uncorrectable registers share the bit layout below. Bits that are not
listed read as zero in all three, and so does bit 5 on bridge 0.

=====  ======================================  ==============
Bit    Error                                   Severity reset
=====  ======================================  ==============
4      Data Link Protocol Error                1
5      Surprise Down Error (bridges 1 to 7)    1
12     Poisoned TLP Received                   0
13     Flow Control Protocol Error             1
16     Unexpected Completion                   0
17     Receiver Overflow                       1
18     Malformed TLP                           1
20     Unsupported Request Error               0
21     ACS Violation                           0
=====  ======================================  ==============

The two correctable registers share the bit layout below. Bits that are not listed
read as zero in both.

=====  ======================================  ==========
Bit    Error                                   Mask reset
=====  ======================================  ==========
0      Receiver Error                          0
6      Bad TLP                                 0
7      Bad DLLP                                0
8      REPLAY_NUM Rollover                     0
12     Replay Timer Timeout                    0
13     Advisory Non-Fatal Error                1
=====  ======================================  ==========

ECRC generation and checking, multiple header recording and the TLP prefix log are
not implemented, so the other bits at 0x158 read as zero.

4.4.6.2 Access Control Services
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ACS capability of bridges 1 to 7 has the fields below. P2P Egress Control and
Direct Translated P2P are not implemented.

======  ======  ======================================  ======  ===========
Offset  Bits    Field                                   Access  Reset
======  ======  ======================================  ======  ===========
0x180   15:0    Extended Capability ID                  RO      0x000D
0x180   19:16   Capability Version                      RO      0x1
0x180   31:20   Next Capability Offset                  RO      0x1A0
0x184   0       ACS Source Validation                   RO      1
0x184   1       ACS Translation Blocking                RO      1
0x184   2       ACS P2P Request Redirect                RO      1
0x184   3       ACS P2P Completion Redirect             RO      1
0x184   4       ACS Upstream Forwarding                 RO      1
0x184   16      ACS Source Validation Enable            RW      0
0x184   17      ACS Translation Blocking Enable         RW      0
0x184   18      ACS P2P Request Redirect Enable         RW      0
0x184   19      ACS P2P Completion Redirect Enable      RW      0
0x184   20      ACS Upstream Forwarding Enable          RW      0
======  ======  ======================================  ======  ===========

4.4.6.3 Downstream Port Containment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DPC capability of bridges 1 to 7 has the fields below. The DPC interrupt uses
the single MSI vector of the bridge. Root port extensions, poisoned TLP egress
blocking, software triggering and DL_Active ERR_COR signalling are not implemented.

======  ======  ======================================  ======  ===========
Offset  Bits    Field                                   Access  Reset
======  ======  ======================================  ======  ===========
0x1A0   15:0    Extended Capability ID                  RO      0x001D
0x1A0   19:16   Capability Version                      RO      0x1
0x1A0   31:20   Next Capability Offset                  RO      0x000
0x1A4   4:0     DPC Interrupt Message Number            RO      0x00
0x1A4   17:16   DPC Trigger Enable                      RW      0x0
0x1A4   18      DPC Completion Control                  RW      0
0x1A4   19      DPC Interrupt Enable                    RW      0
0x1A4   20      DPC ERR_COR Enable                      RW      0
0x1A8   0       DPC Trigger Status                      RW1CS   0
0x1A8   2:1     DPC Trigger Reason                      ROS     0x0
0x1A8   3       DPC Interrupt Status                    RW1CS   0
0x1A8   31:16   DPC Error Source ID                     ROS     0x0000
======  ======  ======================================  ======  ===========

Writing 1 to DPC Trigger Status releases the port as described in section 3.11.3.

4.4.7 Configuration Resets
--------------------------

The configuration registers of a bridge return to their reset values while any
condition below holds, except the sticky fields of sections 4.4.3.1 and 4.4.6.

=============  ======================================================================
Bridge         Held in reset while
=============  ======================================================================
0              Port 0 is not in DL_Active
1 to 7         Port 0 is not in DL_Active, or Secondary Bus Reset of bridge 0 is set
=============  ======================================================================

Writes that arrive while a bridge is held in reset are lost, including writes through
the management window. The link of downstream port *p* is held disabled while port 0
is not in DL_Active, or Secondary Bus Reset of bridge 0 or of bridge *p* is set, or
Link Disable of bridge *p* is set, or port *p* is contained (section 3.11.3 of
:doc:`interface`), or the slot of port *p* is not powered (section 3.12.2 of
:doc:`interface`), and follows these conditions one cycle later.
Port 0 is never disabled.

4.4.8 Simultaneous Writes
-------------------------

A configuration write TLP and a management write can update one register in the
same cycle. The TLP write is applied first and the management write last, byte by
byte under each write's byte enables. A byte enabled in both writes takes the
management value, and bytes enabled in only one write take that write's value. For
an RW1C bit, a 1 written by either write clears the bit.

4.5 Configuration Requests
==========================

The internal completer takes the requests that the buffer slice routes to the
internal function, one per cycle, and sends every completion from the port on which
its request arrived.

4.5.1 Targets
-------------

Configuration requests are served only when they arrive on port 0. The internal bus is the secondary
bus of bridge 0, and it is recognized only while the secondary bus number of
bridge 0 is greater than its primary bus number. A Type 0 request addresses
bridge 0, whatever its bus and device numbers. Only a Type 1 request decodes the internal bus: one whose bus number is the
internal bus addresses device *d* of that bus, which is bridge *d* + 1 for *d* of
0 to 6. Requests with a function number other than 0, requests for device 7 or
above on the internal bus, other Type 1 requests, poisoned configuration writes and
configuration requests from ports 1 to 7 are completed with status UR. Each of these
Unsupported Requests is logged at the bridge of the port on which it arrived, with
its header, as section 3.6.1 of :doc:`interface` gives. A poisoned configuration write
is logged as Poisoned TLP Received instead, and changes no register.

Routing decides on the registers of the first beat (section 3.6.3.1 of
:doc:`interface`), and the completer reads bridge 0's bus numbers when it takes the
request, about 16 cycles later. Software must therefore not send a configuration
request while a configuration write that changes the bus numbers of bridge 0 has not
completed.

A configuration write takes effect in the cycle after the request is accepted, and
a later request to the same register reads the new value.

4.5.2 Completions
-----------------

The completer ID of bridge 0 is its primary bus number with device 0 and function
0. The completer ID of bridge *p* (1 to 7) is the internal bus number with device
*p* - 1 and function 0. The completion of a configuration write carries the completer
ID held before the write. A UR completion carries the completer ID of the bridge of
the port on which the request arrived.

=============================  =========================================================
Request                        Completion
=============================  =========================================================
Configuration read, target     CplD, status SC, one data DW, byte count 4, lower address 0
Configuration write, target    Cpl, status SC, byte count 4, lower address 0
Configuration, no target       Cpl, status UR, byte count 4, lower address 0
Memory read, unsupported       Cpl (CplLk for a locked read), status UR, byte count and
                               lower address from the length, first and last byte
                               enables and address of the request
I/O request, unsupported       Cpl, status UR, byte count 4, lower address 0
AtomicOp, unsupported          Cpl, status UR, byte count of the operand size, lower
                               address 0
Posted request, unsupported    None, counted in INT_POSTED_DROP
Message                        None, handled and counted as in section 3.13 of
                               :doc:`interface`
Completion                     None, counted in INT_CPL_DROP
=============================  =========================================================

A non-posted request that is delivered because its destination went down or was
flushed is completed with status UR in the same way, or with status CA where section
3.13.4 of :doc:`interface` says so. Every completion copies the
requester ID, tag (with T9 and T8), TC and the attributes of its request and leaves
EP and TD clear. It is queued on the VC that its TC maps to at its port (section
3.6.2 of :doc:`interface`) when the completion is made, or on VC0 when the TC is
mapped to neither VC by then, with the RO and IDO attributes as its ordering flags and
its completer ID as its ordering ID.

Completions wait in a queue of four entries per port, which also holds the copies of
broadcast messages. They leave in the order in which they were queued, whatever their
VC, so a completion that waits for credits of its VC holds those behind it. The
completer stops taking requests while the queue of its oldest completion is full, or
while a queue that a broadcast message is copied into is full. A completion whose port
is not in DL_Active is discarded and counted in INT_CPL_DROP, and so is every
completion still queued for a port when it leaves DL_Active.

4.5.3 Data Byte Order
---------------------

The configuration data DW is carried in wire order, with byte 0 (the byte at the
lowest configuration address) in bits 31:24. Byte *k* of a register is bit 8\ *k*
upwards in the tables of section 4.4. A configuration read of register value
0x12345678 therefore returns the data DW 0x78563412, and the management window
returns 0x12345678 for the same register. The first byte enable of a configuration
write selects the register bytes in the same order.

In the descriptors exchanged with the buffer slice, header DW *k* is carried in
``dws[k]`` and the single data DW follows the header (``dws[3]`` for a 3-DW header).

Configuration registers
=======================

Every port of Baffin-PSW is one PCI-to-PCI bridge function with a Type 1
header. Port 0 is the upstream port and every other port is a downstream
port. All functions have the same 4 KiB configuration space, shown below, and
differ only where a field says so. The configuration space of every function
is held by ``bpsw_cfg``, and the error, containment and MSI registers of the
vendor-specific capability are held by the ``bpsw_err`` instance of the
port's leaf.

In the tables, ``NUM_PORTS`` is the number of ports of the build (32, or 8 in
the reduced build) and ``p`` is the port number. Offsets are byte offsets in
the configuration space, and bit numbers are within the 32-bit register at
that offset. A bit or offset that no table lists is reserved, reads 0 and
ignores writes.

.. csv-table:: Configuration space map
   :header: "Offset", "Structure"
   :widths: 20, 80

   "0x000 to 0x03F", "Type 1 header"
   "0x040 to 0x07B", "PCI Express capability (the only entry of the capability list)"
   "0x100 to 0x127", "Virtual Channel extended capability, two VCs"
   "0x140 to 0x18B", "Vendor-specific extended capability (VSEC)"

Reaching a function
-------------------

Configuration requests are accepted on port 0 only. You reach the functions
as follows:

* Port 0 answers Type 0 requests received on port 0 whose Function Number is
  0. Its Device Number is not checked.
* Port ``p`` (1 to ``NUM_PORTS`` - 1) answers Type 1 requests received on
  port 0 whose Bus Number equals port 0's Secondary Bus Number, whose Device
  Number is ``p`` - 1 and whose Function Number is 0.

The switch completes every other Type 0 request received on port 0, and every
Type 1 request to port 0's secondary bus that names a Device Number of
``NUM_PORTS`` - 1 or more or a nonzero Function Number, with Unsupported
Request status. A Type 1 request for a bus from port 0's Secondary Bus Number
plus 1 to its Subordinate Bus Number is forwarded to the downstream port
whose bus range contains it, and the port whose Secondary Bus Number matches
converts it to Type 0. A Type 1 request for any other bus, and every
configuration request received on a downstream port, is an unsupported
request.

Each function has a function ID (bus, device, function), which it uses as
Completer ID and, for port 0, as Requester ID of MSI writes.

.. csv-table:: Function IDs
   :header: "Function", "Bus", "Device", "Function"
   :widths: 25, 35, 25, 15

   "Port 0", "Captured", "Captured", "0"
   "Port p > 0", "Port 0 Secondary Bus Number", "p - 1", "0"

Port 0 captures its bus and device numbers from the Target ID of every Type 0
configuration write that it completes, before the write's completion is
built. Both are 0 after reset.

Access types
------------

.. csv-table::
   :header: "Type", "Read", "Write"
   :widths: 12, 30, 58

   "RO", "Value", "Ignored"
   "RW", "Value", "Written bytes take the write data"
   "RW1C", "Value", "A 1 in a written byte clears the bit, a 0 leaves it"
   "W1", "0", "A 1 in a written byte starts the action"
   "WC", "Value", "Any write to a byte of the field clears the whole field"

Only the bytes whose First DW Byte Enable is set are written. A write with no
byte enable set changes nothing and is completed normally. A read returns all
four bytes whatever the byte enables. Where hardware sets a bit in the same
cycle in which software clears it, the set wins. A field marked "no effect"
is stored and read back but controls nothing in the switch.

Type 1 header
-------------

``VENDOR_ID``, ``DEVICE_ID`` and ``REVISION_ID`` are parameters of the
block. Their defaults (0xFFFE, 0x0032 and 0x00) are placeholders, and a
product build must set ``VENDOR_ID`` to its assigned PCI-SIG Vendor ID. All
ports report the same values.

.. csv-table::
   :header: "Offset", "Bits", "Field", "Access", "Reset", "Notes"
   :widths: 8, 7, 25, 7, 12, 41

   "0x00", "15:0", "Vendor ID", "RO", "VENDOR_ID", ""
   "0x00", "31:16", "Device ID", "RO", "DEVICE_ID", ""
   "0x04", "0", "I/O Space Enable", "RO", "0", "No I/O window"
   "0x04", "1", "Memory Space Enable", "RW", "0", "See below"
   "0x04", "2", "Bus Master Enable", "RW", "0", "See below"
   "0x04", "6", "Parity Error Response", "RW", "0", "No effect"
   "0x04", "8", "SERR# Enable", "RW", "0", "No effect"
   "0x04", "20", "Capabilities List", "RO", "1", "Status register bit 4"
   "0x08", "7:0", "Revision ID", "RO", "REVISION_ID", ""
   "0x08", "31:8", "Class Code", "RO", "0x060400", "PCI-to-PCI bridge"
   "0x0C", "7:0", "Cache Line Size", "RW", "0x00", "No effect"
   "0x0C", "23:16", "Header Type", "RO", "0x01", "Type 1, single function"
   "0x10", "31:0", "Base Address 0", "RO", "0", "No BARs"
   "0x14", "31:0", "Base Address 1", "RO", "0", ""
   "0x18", "7:0", "Primary Bus Number", "RW", "0x00", ""
   "0x18", "15:8", "Secondary Bus Number", "RW", "0x00", ""
   "0x18", "23:16", "Subordinate Bus Number", "RW", "0x00", ""
   "0x1C", "31:0", "I/O Base, I/O Limit, Secondary Status", "RO", "0", "No I/O window, no secondary status"
   "0x20", "15:4", "Memory Base", "RW", "0xFFF", "Address bits 31:20"
   "0x20", "31:20", "Memory Limit", "RW", "0x000", "Address bits 31:20"
   "0x24", "3:0", "Prefetchable Base type", "RO", "0x1", "64-bit"
   "0x24", "15:4", "Prefetchable Memory Base", "RW", "0xFFF", "Address bits 31:20"
   "0x24", "19:16", "Prefetchable Limit type", "RO", "0x1", "64-bit"
   "0x24", "31:20", "Prefetchable Memory Limit", "RW", "0x000", "Address bits 31:20"
   "0x28", "31:0", "Prefetchable Base Upper 32 Bits", "RW", "0xFFFFFFFF", "Address bits 63:32"
   "0x2C", "31:0", "Prefetchable Limit Upper 32 Bits", "RW", "0x00000000", "Address bits 63:32"
   "0x30", "31:0", "I/O Base and Limit Upper 16 Bits", "RO", "0", ""
   "0x34", "7:0", "Capabilities Pointer", "RO", "0x40", ""
   "0x38", "31:0", "Expansion ROM Base Address", "RO", "0", ""
   "0x3C", "7:0", "Interrupt Line", "RW", "0x00", "No effect"
   "0x3C", "15:8", "Interrupt Pin", "RO", "0x00", "No INTx"
   "0x3C", "16", "Bridge Control: Parity Error Response Enable", "RW", "0", "No effect"
   "0x3C", "17", "Bridge Control: SERR# Enable", "RW", "0", "No effect"

Every other Command, Status and Bridge Control bit reads 0. Errors are
reported only through the vendor-specific capability.

A memory window is open when its base is not above its limit. It then covers
the addresses from base × 1 MiB up to limit × 1 MiB + 0xF_FFFF, compared as
32-bit addresses for the memory window and as 64-bit addresses (upper 32 bits
included) for the prefetchable window. The reset values close both windows.
The effect of Memory Space Enable and Bus Master Enable on routing is given
in the section "Routing" of the Interface document. The switch sends MSI
writes only while port 0's Bus Master Enable is set.

PCI Express capability
----------------------

.. csv-table::
   :header: "Offset", "Bits", "Field", "Access", "Reset", "Notes"
   :widths: 8, 7, 25, 7, 12, 41

   "0x40", "7:0", "Capability ID", "RO", "0x10", ""
   "0x40", "15:8", "Next Capability Pointer", "RO", "0x00", "End of list"
   "0x40", "19:16", "Capability Version", "RO", "0x2", ""
   "0x40", "23:20", "Device/Port Type", "RO", "0x5 or 0x6", "0x5 (upstream switch port) at port 0, 0x6 (downstream switch port) elsewhere"
   "0x44", "2:0", "Max Payload Size Supported", "RO", "0x2", "512 bytes"
   "0x44", "15", "Role-Based Error Reporting", "RO", "1", ""
   "0x48", "3:0", "Error reporting enables", "RW", "0x0", "No effect"
   "0x48", "4", "Enable Relaxed Ordering", "RW", "1", "Honor RO on TLPs received on this port"
   "0x48", "7:5", "Max Payload Size", "RW", "0x0", "See below"
   "0x48", "11", "Enable No Snoop", "RW", "1", "No effect"
   "0x48", "14:12", "Max Read Request Size", "RW", "0x2", "No effect"
   "0x4C", "3:0", "Max Link Speed", "RO", "0x5", "32 GT/s"
   "0x4C", "9:4", "Maximum Link Width", "RO", "0x04", "x4"
   "0x4C", "20", "Data Link Layer Link Active Reporting Capable", "RO", "1", ""
   "0x4C", "31:24", "Port Number", "RO", "p", ""
   "0x50", "6", "Common Clock Configuration", "RW", "0", "No effect"
   "0x50", "7", "Extended Synch", "RW", "0", "No effect"
   "0x50", "19:16", "Current Link Speed", "RO", "0x5", ""
   "0x50", "25:20", "Negotiated Link Width", "RO", "0x04", ""
   "0x50", "29", "Data Link Layer Link Active", "RO", "link state", "1 while the port's link is up"
   "0x54 to 0x60", "31:0", "Slot and Root registers", "RO", "0", "No slot, not a root port"
   "0x64", "16", "10-Bit Tag Completer Supported", "RO", "1", ""
   "0x64", "20", "Extended Fmt Field Supported", "RO", "1", ""
   "0x68", "8", "IDO Request Enable", "RW", "0", "Honor IDO on requests received on this port"
   "0x68", "9", "IDO Completion Enable", "RW", "0", "Honor IDO on completions received on this port"
   "0x6C", "7:1", "Supported Link Speeds Vector", "RO", "0x1F", "2.5 to 32 GT/s"
   "0x70", "3:0", "Target Link Speed", "RO", "0x5", ""
   "0x74 to 0x78", "31:0", "Slot registers 2", "RO", "0", ""

Max Payload Size takes only the values 0 (128 bytes), 1 (256 bytes) and 2
(512 bytes). A write of a larger value leaves the field unchanged, while the
other bits of the written bytes are still written. The port's tx drops and
reports a TLP whose payload is larger than its own Max Payload Size.

Device Status, Link Status bits other than those listed, Device Status 2 and
Link Status 2 read 0. Link speed and width are reported as above whether the
link is up or not.

Virtual Channel capability
--------------------------

Each port has VC0 and VC1. TC0 always maps to VC0. A TC maps to VC1 when its
bit in VC1's TC/VC Map is set, whether VC1 Enable is set or not, and to VC0
otherwise. VC0's map is not written by software and always reads as the
complement of VC1's map. A TC that maps to VC1 while VC1 Enable is clear
belongs to no enabled VC of the port. The port then treats a TLP that it
receives on that TC as malformed, and a TLP routed to the port on that TC has
no route (Interface document, sections "Errors" and "Routing"). Completions
that the switch synthesizes on such a TC leave on VC0. The VC arbitration
scheme is the hardware fixed scheme, a weighted round robin whose weights are
in the vendor-specific capability. Port arbitration at every egress is round
robin.

.. csv-table::
   :header: "Offset", "Bits", "Field", "Access", "Reset", "Notes"
   :widths: 8, 7, 25, 7, 12, 41

   "0x100", "15:0", "Extended Capability ID", "RO", "0x0002", ""
   "0x100", "19:16", "Capability Version", "RO", "0x1", ""
   "0x100", "31:20", "Next Capability Offset", "RO", "0x140", ""
   "0x104", "2:0", "Extended VC Count", "RO", "1", ""
   "0x104", "6:4", "Low Priority Extended VC Count", "RO", "1", ""
   "0x108", "7:0", "VC Arbitration Capability", "RO", "0x01", "Hardware fixed"
   "0x10C", "31:0", "Port VC Control and Status", "RO", "0", ""
   "0x110", "7:0", "VC0 Port Arbitration Capability", "RO", "0x01", "Hardware fixed"
   "0x114", "0", "VC0 TC/VC Map, TC0", "RO", "1", ""
   "0x114", "7:1", "VC0 TC/VC Map, TC7 to TC1", "RO", "0x7F", "Complement of VC1's map"
   "0x114", "26:24", "VC0 VC ID", "RO", "0", ""
   "0x114", "31", "VC0 VC Enable", "RO", "1", ""
   "0x118", "31:0", "VC0 Resource Status", "RO", "0", "Negotiation never pending"
   "0x11C", "7:0", "VC1 Port Arbitration Capability", "RO", "0x01", "Hardware fixed"
   "0x120", "0", "VC1 TC/VC Map, TC0", "RO", "0", ""
   "0x120", "7:1", "VC1 TC/VC Map, TC7 to TC1", "RW", "0x00", ""
   "0x120", "26:24", "VC1 VC ID", "RO", "1", ""
   "0x120", "31", "VC1 VC Enable", "RW", "0", ""
   "0x124", "31:0", "VC1 Resource Status", "RO", "0", "Negotiation never pending"

You must enable VC1 identically at both ends of a link, because the switch
does not negotiate VCs with the link partner. Setting VC1 Enable restarts
the flow control of VC1 in both directions, with the link up or down
(Interface document, sections "Credit advertisement" and "Transmit
interface"). While VC1 is disabled, VC0 can hold all eight NP headers of
the port, and VC1's advertisement then waits until one of them is free.

Vendor-specific capability
--------------------------

The VSEC has VSEC ID 0x0001 and revision 1. Its first two registers after the
headers control routing and arbitration of the port. The rest hold the
port's error state, and the MSI registers at the end are implemented in port
0 only. Registers marked "port 0 only" read 0 and ignore writes at other
ports. Registers marked "downstream only" read 0 and ignore writes at port 0.

.. csv-table::
   :header: "Offset", "Bits", "Field", "Access", "Reset", "Notes"
   :widths: 8, 7, 25, 7, 12, 41

   "0x140", "15:0", "Extended Capability ID", "RO", "0x000B", ""
   "0x140", "19:16", "Capability Version", "RO", "0x1", ""
   "0x140", "31:20", "Next Capability Offset", "RO", "0x000", "End of list"
   "0x144", "15:0", "VSEC ID", "RO", "0x0001", ""
   "0x144", "19:16", "VSEC Revision", "RO", "0x1", ""
   "0x144", "31:20", "VSEC Length", "RO", "0x04C", "Bytes"
   "0x148", "0", "P2P Request Redirect Enable", "RW", "0", "Downstream only"
   "0x148", "1", "P2P Completion Redirect Enable", "RW", "0", "Downstream only"
   "0x148", "2", "Source Validation Enable", "RW", "0", "Downstream only"
   "0x14C", "3:0", "VC0 Weight", "RW", "0x0", "VC0 sends up to weight + 1 TLPs per round"
   "0x14C", "11:8", "VC1 Weight", "RW", "0x0", "VC1 sends up to weight + 1 TLPs per round"
   "0x150", "8:0", "Error Status", "RW1C", "0x000", "One bit per event kind, table below, bit 7 reserved"
   "0x154", "8:0", "Error Mask", "RW", "0x000", "A set bit keeps the status bit out of the interrupt, bit 7 reserved"
   "0x158", "5:0", "Containment Trigger Enable", "RW", "0x00", "Per event kind 0 to 5, downstream only"
   "0x158", "31", "Contain", "W1", "0", "Contains the port, downstream only"
   "0x15C", "0", "Contained", "RW1C", "0", "Clearing releases the port"
   "0x160", "0", "Header Log Valid", "RW1C", "0", "Clearing rearms the log"
   "0x160", "7:4", "Header Log Kind", "RO", "0x0", "Event kind of the logged header"
   "0x164", "31:0", "Header Log DW0", "RO", "0", ""
   "0x168", "31:0", "Header Log DW1", "RO", "0", ""
   "0x16C", "31:0", "Header Log DW2", "RO", "0", ""
   "0x170", "31:0", "Header Log DW3", "RO", "0", "0 for a 3-DW header without a prefix"
   "0x174", "15:0", "Error Event Count", "WC", "0x0000", "Every event of the port, saturates at 0xFFFF"
   "0x174", "31:16", "Poisoned TLP Count", "WC", "0x0000", "Events of kind 3, saturates at 0xFFFF"
   "0x178", "0", "MSI Enable", "RW", "0", "Port 0 only"
   "0x17C", "31:2", "MSI Address Low", "RW", "0", "Port 0 only, bits 1:0 read 0"
   "0x180", "31:0", "MSI Address High", "RW", "0", "Port 0 only"
   "0x184", "31:0", "MSI Data", "RW", "0", "Port 0 only"
   "0x188", "31:0", "Interrupt Status", "RO", "0", "Port 0 only, bit n set while port n has an unmasked status bit set"

The VC weights apply at the port's egress while both VCs have a TLP ready to
start.

Error events
~~~~~~~~~~~~

Each error event belongs to one port and sets the Error Status bit of its
kind in that port's VSEC. Events of the port's receive side come from TLPs
received on its link, and events of its transmit side from TLPs leaving it.

.. csv-table::
   :header: "Bit (kind)", "Event", "Side", "What the switch does with the TLP"
   :widths: 10, 35, 10, 45

   "0", "Malformed TLP", "Receive", "Dropped"
   "1", "Unsupported request: non-posted request with no route", "Receive", "Dropped and completed with UR"
   "2", "Posted request with no route", "Receive", "Dropped"
   "3", "Poisoned TLP (EP set)", "Receive", "Forwarded unchanged"
   "4", "Payload larger than the port's Max Payload Size", "Transmit", "Dropped"
   "5", "Source validation failure (Requester ID outside the port's secondary to subordinate bus range, Source Validation Enable set)", "Receive", "Dropped, and completed with UR if non-posted"
   "6", "Non-posted request for the port while it is contained or its link is down", "Transmit", "Completed with UR"
   "8", "Malformed TLP without a credit class (reserved Fmt and Type, or two or more prefixes)", "Receive", "Dropped, and a downstream port is contained"

A request has no route when no port's window or bus range claims it, when it
is an I/O request, when the port that would take it is contained, has its
link down or maps the request's TC to its disabled VC1, or when a Command
register enable refuses it as the section "Routing" of the Interface document
gives. Bit 7 belongs to no event. INTx messages and PME_TO_Ack that the
switch terminates (section "Messages from the switch") set no status bit, are
not logged and are not counted. Posted requests and completions that reach a
contained port, or one whose link is down, are dropped without an event. A
configuration request that ``bpsw_cfg`` completes with UR sets no status bit.

Every event also does the following at its port:

* When Header Log Valid is clear, the first four DW of the TLP's first beat
  (section "Beat layout" of the Interface document) are copied to Header Log
  DW0 to DW3 (in the header diagrams' bit order, so DW0 bits 31:29 hold Fmt),
  its kind to Header Log Kind, and Header Log Valid is set. For a TLP with a
  prefix, DW0 holds the prefix and the header follows it. Later events leave
  the log unchanged until you clear Header Log Valid, which leaves the logged
  header and kind readable. When the receive and transmit sides report an
  event in the same cycle, the receive event is logged.
* Error Event Count is incremented, and Poisoned TLP Count too for kind 3.
  Both stop at 0xFFFF. A counter cleared by a write in the same cycle as an
  event counts that event.
* When the Containment Trigger Enable bit of its kind is set, the port is
  contained.

Containment
~~~~~~~~~~~

A downstream port is contained when you write 1 to Contain, when an event
whose Containment Trigger Enable bit is set occurs at the port, or when a
kind 8 event occurs at the port, which contains it whatever the trigger
enables hold. Contained then reads 1 and stays set until you clear it. Port 0
cannot be contained, because configuration requests arrive through it.

While a port is contained:

* Its receive side ends a TLP that is arriving with a nullified end, so a
  forwarded part of it is discarded at its egress, and then drops everything
  it receives. The credits of dropped TLPs are returned to the link partner.
* TLPs already routed to the port are handled at its transmit side. Posted
  requests and completions are dropped, and non-posted requests are completed
  with UR (kind 6). The completion is not sent when the requester's link has
  gone down since the request arrived, as the section "Link down and link up"
  of the Interface document gives.
* Other ports no longer route new TLPs to it. Their non-posted requests for it
  are completed with UR by the receiving port (kind 1 at that port), and their
  posted requests for it are dropped (kind 2 at that port).
* Its configuration space stays reachable, so you can read its logs and
  release it.

A port whose link is down is treated as contained until the link comes back
up, but its Contained bit is not set by the link state.

You release the port by writing 1 to Contained. The port accepts TLPs from
its link again from the next TLP that starts after the release. Before
releasing, you should clear Error Status and Header Log Valid so that the
next fault is logged. After a kind 8 event, take the link down and up before
the release, as the section "Credit advertisement" of the Interface document
asks.

MSI
~~~

The switch raises one interrupt for all its ports. The interrupt condition is
true while MSI Enable and port 0's Bus Master Enable are both set and some
port has an Error Status bit set whose Error Mask bit is clear. Each time the
condition goes from false to true, the switch sends one MSI write through port
0. A rise is merged into the pending MSI only while that MSI waits to be
taken into the switch. Once it has been taken, a new rise sends another MSI,
even while the first still waits at port 0. Your handler should read
Interrupt Status, clear the status bits of the ports it names, and read
Interrupt Status again until it is 0, because a new event at a port that is
already pending sends no MSI.

The MSI write is a memory write with one DW of data (MSI Data, byte 0 being
bits 7:0), First DW Byte Enable 0xF, TC 0, no attributes, Tag 0 and Requester
ID equal to port 0's function ID. It uses a 3-DW header when MSI Address High
is 0 and a 4-DW header otherwise. The address is MSI Address High and MSI
Address Low with bits 1:0 zero.

Messages from the switch
------------------------

The switch sends Assert_INTx, Deassert_INTx and PME_TO_Ack on port 0 as
the section "Messages terminated by the switch" of the Interface document
gives. Each is a message with a 4-DW header and no data, TC 0, Attr 0, Tag 0
and port 0's function ID as Requester ID. DW2 and DW3 are 0.

.. csv-table::
   :header: "Message", "Routing (Type bits 2:0)", "Message Code"
   :widths: 40, 30, 30

   "Assert_INTA to Assert_INTD", "100 (local)", "0x20 to 0x23"
   "Deassert_INTA to Deassert_INTD", "100 (local)", "0x24 to 0x27"
   "PME_TO_Ack", "101 (gather)", "0x1B"

Completions from the switch
---------------------------

The switch builds every completion it sends from the request's header.
Requester ID, Tag (with its bits 9 and 8 in the T9 and T8 fields), TC and
Attr bits 1:0 are copied from the request, and Attr bit 2, BCM, TD and EP are
0. Byte Count is 4 and Lower Address is 0.

.. csv-table::
   :header: "Request", "Completion", "Status", "Completer ID"
   :widths: 30, 20, 15, 35

   "Configuration read of a function", "CplD, Length 1", "SC", "That function's ID"
   "Configuration write of a function", "Cpl", "SC", "That function's ID (after capture, at port 0)"
   "Configuration request to no function", "Cpl", "UR", "Port 0's function ID"
   "Kind 1 or kind 5 non-posted request", "Cpl", "UR", "ID of the port that received the request"
   "Kind 6 non-posted request", "Cpl", "UR", "ID of the contained port"

The switch accepts one configuration request a cycle while port 0 takes every
completion as it is offered. The data of a configuration read completion is
the register value with byte 0 holding bits 7:0. A configuration write takes
effect before its completion is sent. The order in which these completions
leave port 0 is given in the section "Ordering" of the Interface document.

A port holds the NP header credit of a request that the switch completes with
UR until the completion has entered the switch. Because the port never has
more than 8 NP header credits outstanding across both VCs, at most 8 such
completions wait at a port and none is ever lost.

Reset
-----

The block has one clock and one reset. While reset is asserted, no
configuration request is accepted and no completion or MSI is sent. When
reset ends, every register holds its reset value: bus and device numbers
captured by port 0, header logs, counters, Contained, MSI registers and the
interrupt condition included. There are no sticky registers, and a write to a
register has no effect beyond that register and the routing it controls (the
switch has no function level reset, and Bridge Control Secondary Bus Reset is
not implemented).

Configuration writes and traffic in flight
------------------------------------------

A TLP's egress port and VC are decided from the register values in force when
its header is looked up at its ingress port (section "Routing" of the
Interface document gives the cycle), and a TLP that has been routed
keeps its egress port and VC whatever you write afterwards. Likewise the
relaxation enables of the ingress port are applied when a TLP is queued. A
write to a window, a bus number, an enable, a TC/VC map or a redirect bit
therefore affects only TLPs looked up after it, and since the write takes
effect before its completion is sent, every request that the host sends after
receiving that completion is routed by the new values. Requests already routed
to a port that you then contain are handled at that port's transmit side as
described under Containment. The Max Payload Size check and the VC weights are
applied at egress, with the values in force when the TLP starts on the link.

Architecture
============

Baffin-PSW is a folded Clos switch. Its 32 x4 ports are grouped eight to a
leaf, and the four leaves are joined by eight planes. Every leaf keeps the
TLPs that its own ports receive in its packet buffer. From there a TLP
goes through the leaf switch either directly to a tx port on the same leaf,
or up one plane to the leaf of its egress port. Inside the switch everything
moves as 32-byte cells on 256-bit paths, on one core clock (``i_clk``, 600
MHz) with one synchronous active-low reset (``i_rst_n``).

Port p sits on leaf ``p / PORTS_PER_LEAF`` at local index
``p % PORTS_PER_LEAF``. ``PORTS_PER_LEAF`` (8) and ``NUM_PLANES`` (8) can
both be set to 2 for short regressions. There are always four leaves, and
the field widths of the shared types stay at full size in every build.

Units
-----

``bpsw_top`` contains only the units below and their connections. RAMs are
placed behind the ``bpsw_ram_1p`` and ``bpsw_ram_1r1w`` wrappers.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Unit
     - Instances
     - Function
   * - ``bpsw_rx``
     - 32
     - DLL receive interface, header decode and checks, credit
       advertisement, injection of switch-generated TLPs
   * - ``bpsw_route``
     - 4
     - Memory-window, bus-number and implicit routing, TC-to-VC lookup,
       peer-to-peer redirect and source validation, one lookup lane per
       port of its leaf
   * - ``bpsw_buf``
     - 4
     - 128 KiB packet buffer in per-port bank groups with free lists and
       cell links, eight write ports and eight read ports
   * - ``bpsw_ordq``
     - 32
     - Per-port P, NP and Cpl queues per VC, pass and bypass choice, read
       port control
   * - ``bpsw_plsel``
     - 4
     - Stream and flow tables, dispatch and ack counts, plane choice
   * - ``bpsw_leaf``
     - 4
     - 16-input cell switch with six internal VCs and two lanes into each
       tx port
   * - ``bpsw_spine``
     - 8
     - 4 x 4 plane with an input buffer per leaf
   * - ``bpsw_tx``
     - 32
     - 2 KiB staging, egress ordering, link credit gating, VC arbitration,
       acks, containment drain
   * - ``bpsw_cfg``
     - 1
     - Configuration space of all 32 port functions and service of
       configuration requests
   * - ``bpsw_err``
     - 4
     - Error collection, completion synthesis, containment, logs. The
       instance on leaf 0 also sends MSI writes.

Cells and sidebands
-------------------

A TLP's first cell carries the header, padded to four DW, in bits
``[127:0]`` and the first 16 payload bytes in bits ``[255:128]``. Every
further cell carries 32 payload bytes. A TLP with L payload bytes takes
``ceil((16 + L) / 32)`` cells: one for a read, nine for a 256-byte write and
17 for a 512-byte write. The DLL interfaces at the top level use the same
layout, which the Interface document gives bit by bit.

A UR completion that ``bpsw_err`` or ``bpsw_cfg`` synthesizes has no
payload, and its cell carries a link stamp in bits that the link never sees.
Bit 255 (``STAMP_VALID_BIT``) marks the stamp, and bits 254 to 252 hold the
count of the requester port's link-downs, modulo eight, at the time the
first beat of the request arrived (``LINK_GEN_W``). Rx takes the count at
that beat and places it in the descriptor (``desc_t.link_gen``) and in the
error event (``err_ev_t.link_gen``). A request that rx answers itself (kinds
1 and 5) gets its stamp from the event, and ``bpsw_err`` drops a queued
completion whose count is no longer the port's. A routed request carries the
count in its start cell (``cell_sb_t.link_gen``) to its egress port. When
that port is contained or its link is down, tx returns the count in the kind
6 event, and ``bpsw_err`` stamps the drain completion with it. Port 0's
walker hands the count of a configuration request from its descriptor to
``bpsw_cfg`` beside the configuration cell, and ``bpsw_cfg`` keeps it with
the completion and stamps the UR completion of a request to no function. A
completion with status SC carries no stamp, because only UR completions are
dropped for a link-down (Interface, Link down and link up). Every injected
TLP is marked in its start cell (``cell_sb_t.inj``). The requester port's tx
drops an injected, stamped completion whose count differs from its own,
whichever port injected it, and clears both fields as it stages the cell.

Every internal link carries a ``cell_t``. The types are defined once in the
package ``bpsw_pkg``, and the tables below give their fields from the most
significant down.

.. list-table:: ``cell_t`` (296 bits)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``sop``
     - 1
     - Start cell of a TLP
   * - ``eop``
     - 1
     - End cell of a TLP
   * - ``ivc``
     - 3
     - Internal VC: egress VC (1 bit) and class (2 bits, P = 0, NP = 1,
       Cpl = 2)
   * - ``dw_cnt``
     - 4
     - Valid DW of an end cell, 1 to 8
   * - ``nullify``
     - 1
     - The TLP ending with this cell is nullified
   * - ``sb``
     - 30
     - Routing sideband (``cell_sb_t``), meaningful on a start cell
   * - ``data``
     - 256
     - Cell data

.. list-table:: ``cell_sb_t`` (30 bits)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``dst_port``
     - 5
     - Egress port
   * - ``src_port``
     - 5
     - Ingress port
   * - ``plane``
     - 3
     - Plane chosen by ``bpsw_plsel``
   * - ``cfg_t0``
     - 1
     - Convert the Type 1 configuration request to Type 0 at the egress
   * - ``ack_req``
     - 1
     - The destination tx must return an ack
   * - ``tag``
     - 11
     - ``ack_tag_t``: ``on_bound``, ``off_ro``, ``off_ido`` (which count the
       ack decrements), ``flow_vld`` and the 7-bit ``flow_idx``
   * - ``inj``
     - 1
     - Generated by the switch
   * - ``link_gen``
     - 3
     - Link-down count of the ingress port at the first beat

.. list-table:: ``ack_t`` (27 bits), tx to plsel
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``src_port``
     - 5
     - Ingress port of the acknowledged TLP, selects the plsel of its leaf
   * - ``dst_port``
     - 5
     - Egress port, together with ``src_port`` and ``vc`` the stream
   * - ``vc``
     - 1
     - Egress VC
   * - ``cls``
     - 2
     - Class
   * - ``plane``
     - 3
     - Plane that carried the TLP
   * - ``tag``
     - 11
     - The ``ack_tag_t`` copied from the start cell

.. list-table:: ``desc_t`` (39 bits), one per stored TLP
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``head``
     - 9
     - Address of the start cell (unit and cell within the unit)
   * - ``cells``
     - 5
     - Length in cells, 1 to 17
   * - ``dst_port``
     - 5
     - Egress port
   * - ``dst_vc``
     - 1
     - Egress VC
   * - ``cls``
     - 2
     - Class
   * - ``ro``
     - 1
     - RO set and enabled on the ingress port
   * - ``ido``
     - 1
     - IDO set and enabled on the ingress port
   * - ``pass_p``
     - 1
     - The TLP may pass posted requests (RO honored on an NP with data or a
       Cpl)
   * - ``flow_idx``
     - 7
     - Flow table index for IDO writes and completions
   * - ``disp``
     - 2
     - Forward, discard, broadcast or configuration
   * - ``inj``
     - 1
     - Generated by the switch, uses the injection reserve
   * - ``cfg_t0``
     - 1
     - Type 1 to Type 0 conversion at the egress
   * - ``link_gen``
     - 3
     - Link-down count of the ingress port at the first beat

.. list-table:: ``inj_t`` (268 bits), injected TLP, always one cell
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``dst_port``
     - 5
     - Egress port, given by the generator
   * - ``dst_vc``
     - 1
     - Egress VC
   * - ``cls``
     - 2
     - Class
   * - ``dw_cnt``
     - 4
     - Valid DW of the cell
   * - ``data``
     - 256
     - Header and payload in cell layout

Internal VCs
------------

An internal VC is the egress VC (0 or 1) combined with the class, six in
all (index ``vc * 3 + cls``). Every leaf output, spine input and spine
output has all six. Cells of different internal VCs interleave cycle by
cycle on a link. Within one internal VC an output lane is held by one packet
from its start cell to its end cell, and packets of the same internal VC
never interleave on a lane. Every internal hop is flow controlled with cell
credits per internal VC.

Ingress
-------

``bpsw_rx`` takes one beat a cycle from the DLL. The beats of a TLP arrive
on consecutive cycles and are written into the packet buffer as they come,
while the header is decoded and checked. Rx sends the decoded header to its
lane of ``bpsw_route``, which answers exactly three cycles later
(``ROUTE_LAT``) with the disposition, egress port, egress VC and Type 0
conversion. Rx then enqueues a descriptor in its port's ``bpsw_ordq``. The
enqueue has no ready, because every descriptor is backed by an advertised
credit or by the injection reserve.

A header fault marks the TLP for discard before it is queued. A length
fault shows only at the end beat and is carried as ``nullify``, so a TLP
already forwarded by cut-through leaves nullified. The readers stop by the
declared length, so every TLP is completed to its declared cell count.
Beats past the declared length are dropped, and the last declared cell
carries ``nullify``. A TLP whose end beat comes early gets ``nullify`` on
its last cell without an end, and the buffer supplies the rest of it from
its pad unit (see `Packet buffer`_). If the link goes down or the port is
contained while a TLP is open, rx closes it at once in the same way, with a
synthetic cell that carries ``nullify``. No reader, fabric path or tx is
then left waiting for cells that will never arrive. A single-cell TLP with
a length fault is discarded and never nullified.

A TLP with a reserved Fmt and Type has no credit class. Rx drops it and
reports it to ``bpsw_err`` as a fatal event (``EV_FATAL``) with its header,
and ``bpsw_err`` contains the port. A message that ``bpsw_route`` answers
with ``RDISP_MSG`` (INTx and PME_TO_Ack from a downstream port) is
discarded, its credits come back as for any discarded TLP, and rx reports
it to ``bpsw_err`` as ``EV_MSG`` with its header. A TC that the port maps
to VC1 while VC1 is disabled makes the TLP malformed.

Rx computes the credit advertisement, whose rules are in the section
"Credit advertisement" of the Interface document. Every class of an enabled
VC keeps a minimum (one header, and 32 data credits for P and Cpl or two for
NP). A class that received a TLP in the last 480 cycles is topped up toward
its ceiling (48 headers and 752 data credits for P and Cpl, 7 and 16 for
NP) once every 16 cycles, from the room of the port's reservation that
neither outstanding credits nor stored TLPs use. The room is split evenly
among the classes that want more. While several P and Cpl classes are
active, each is topped up only to an even share of the reservation and to
about twice what it received in the last 256 to 512 cycles, because credit
that a class holds when it goes idle cannot be taken back. Room comes back
as ``bpsw_ordq`` releases
the cells and descriptors of stored TLPs. Rx also counts the cells it has
put into the buffer and compares them with the units that the buffer
reports held (``o_units_used``). Cells stranded in a unit whose other TLP
has left are kept out of the room until the unit is freed. At a link-down the advertisement
restarts, and after the next link-up rx holds the limits at zero until the
port's free cells and descriptors, counting those still held by earlier
TLPs, can back the minimum advertisement.

Rx also takes TLPs that the switch generates (``inj_t``) from
``bpsw_err``. An injected TLP is one cell, enters in a cycle with no link
beat, carries its egress port and skips routing. It uses an injection
reserve of two units and two descriptors per port that lies outside the
advertised credits. Configuration completions and MSI writes enter at port
0, UR completions at the port that received the request, and containment
drain completions at the contained port.

Packet buffer
-------------

Each leaf's ``bpsw_buf`` holds 128 KiB as 64 banks of 64 rows of 256 bits,
4096 cells in all. Each bank is one ``fakeram7_64x256`` macro and does one
access a cycle. The banks are divided evenly
among the leaf's ports, and each port owns a group of
``NUM_BANKS / PORTS_PER_LEAF`` banks. A group has one writer, the port's
rx, and one reader, the port's ordq read port, so ports never meet on a
bank.

Storage is allocated in units of two cells. A unit is one row of an
adjacent bank pair of the group, and the low bits of the unit number pick
the pair. A port uses 256 units at every size, so at
``PORTS_PER_LEAF = 2`` it uses 16 rows of each of its 16 pairs. Unit 255
is the port's pad unit (below). The other 255 units hold the port's
reservation of 253 units, its injection reserve of two units, and the at
most two cells that sharing units between TLPs leaves unused.

The writer fills units cell by cell in arrival order. A TLP starts in the
free second cell of the unit where the previous TLP ended, when there is
one, and otherwise in a new unit. A unit is taken from the port's free list
only when a TLP starts with no open unit or continues past the second cell
of a unit, so an idle port holds no empty unit. The start cell's pointer
(unit and cell) reaches rx ``BUF_HEAD_LAT`` (1) cycle after the start beat,
in the cycle the cell is written.

Each unit has an 8-bit link to the next unit of the port's chain and a
done bit, nine bits in all, held in flops beside the banks. The free units
of a group form a list threaded through the same links. Units not used
since reset are handed out from a counter, so the arrays need no reset. A
reader stops at a TLP's last cell by its length, not by the link.

The nullify mark is coded in the link, because the link of a unit that
holds a nullified end is never followed. Such a unit links to itself when
the end is in its first cell and to the pad unit when it is in its second.
A unit opened by a cell that is not nullified links to a code that is
neither (unit 1 for unit 0, otherwise unit 0) until the writer moves on.
The mark of a read is therefore the returned link compared with the unit
itself for a first cell and with the pad unit for a second cell.

A nullified cell ends sharing, so the next TLP starts in a new unit and a
mark never belongs to two TLPs. When rx writes a cell with ``nullify`` but
without an end, the TLP has closed before its declared length. The buffer
then links the unit to the pad unit, which is never allocated, links to
itself and reads as nullified. The reader therefore finds exactly the
declared number of cells, the last of them nullified, and nothing has to be
written after the early end. A TLP can also close early in the second cell
of a unit that holds the end of the previous TLP in its first cell. That
end still reads clear, because only a second cell takes the pad code as a
mark.

A read is accepted in the cycle it is asked for, unless the cell is the
writer's next cell and not yet written, or the writer uses the same bank in
that cycle. The writer always wins, and the reader asks again. The link of
the unit read returns ``BUF_LINK_LAT`` (1) cycle later. The cell and its
unit's nullify mark return ``BUF_RD_LAT`` (2) cycles later from a register
after the bank multiplexer, so the SRAM output does not have to reach the
read port in the same cycle. A read with skip returns only the link and
uses no bank. With eight writers and eight readers at line rate, 2.9
percent of reads wait for a bank (``make test``, ``buf_linerate_ppl8``).
With two macros stacked in each bank, half as many banks, it was 3.8
percent, so doubling the banks removes about a quarter of the waits, not
half of them.

The read port reports each cell that will never be read again as done, at
most one a cycle. A unit is freed when both its cells are done, in either
order, because a unit may hold the end of one TLP and the start of the
next. A cell is not freed when it is read, because a cell that the leaf
refuses is read again.

Ordering queues
---------------

Each ``bpsw_ordq`` keeps P, NP and Cpl queues per ingress VC for its port,
68 descriptors in all (66 plus the injection reserve). Every entry is
tagged with the port's arrival sequence number. Ordering is kept per stream,
where a stream is (ingress port, egress port, egress VC). This is at least as
strong as ordering per traffic class.

A granted entry leaves its queue, but its descriptor stays allocated until
the read port has read the packet. A discard or configuration request frees
its descriptor when it is handed to the walker. Both happen before rx gets
the credits back, so the descriptors cover every TLP that rx has accepted
and not yet released.

The walker of the read port steps through the cells of a discard, of a
configuration request (port 0 only), and of a broadcast whose copies are
all granted. It takes one walk at a time, and a finished broadcast goes
ahead of the next walk from the queues. A configuration request is handed
to the walker only while the configuration cell before it has been taken by
``bpsw_cfg``. Discards are handed over meanwhile. A walker that waited on
its first cell could not free a broadcast, and ``bpsw_cfg`` may be waiting
for completions queued behind that broadcast at port 0, so port 0 would
stop for good.

Sequence numbers are free running and wrap while an entry can wait without
limit. They are therefore used only to choose among eligible entries and
never to decide a pass. Ordering between queues is kept by counts instead. A
P queue keeps its entries in arrival order. An NP or Cpl entry records at
enqueue how many P entries of its VC are ahead of it and how many of those
belong to its own stream. Both counts fall as those P entries leave, and the
entry may not pass queued P while its own-stream count is above zero. A P
entry in the scheduling window compares streams with the P entries ahead of
it.

The scheduler looks at the oldest eight entries of each queue
(``SCHED_WINDOW``) in parallel and picks the oldest eligible one. An entry
is eligible when the ordering table lets it pass every older entry of its
stream that is still queued, when ``bpsw_plsel`` grants it a path, and when
the read port has room for it in its internal VC.
Within the window, entries of other streams pass freely, which removes
head-of-line blocking there. An entry behind eight or more older entries of
its queue waits for them, whatever their egress ports.
Each queue registers its candidate for the next cycle. It works out the
candidate twice, once as if its current candidate were picked in this cycle
and once as if it were not, and the pick only chooses between the two
results. This keeps the window compares off the path of the pick.

RO is honored only when the ingress port enables it (Device Control bit
4). IDO is honored only between posted requests and only when the ingress
port sets IDO Request Enable (Device Control 2 bit 8). Otherwise the TLP is
ordered as if the attribute were clear. Attributes are forwarded unchanged.

Broadcast messages arrive only on port 0. Its ordq keeps one broadcast in
progress in a side register with the mask of ports still to serve, and sends
one copy per downstream port as a P of that stream. Each copy goes on the VC
that its egress port maps the message's TC to, VC1 only while that port
enables it. The scheduler reads the maps from a copy that it samples every
cycle, so a map write reaches the copy choice one cycle after the
configuration register takes it. A copy picked before that, and a copy
already at plane selection, keeps its VC. The copies of one broadcast can
therefore leave on different VCs when the map changes while the broadcast
is queued. Other TLPs keep the VC they took when they were routed. The ordq
takes the TC from its port's route request, which rx makes ``ROUTE_LAT``
cycles before the enqueue, and keeps it in the broadcast's entry in place of
the destination port. The read port frees the
cells once the last copy has been handed over and every copy's end cell
has been granted. A new broadcast waits until the previous one is freed.

Each ordq drives one read port of the buffer and one input of the leaf
switch. The read port keeps one open packet per internal VC and interleaves
their cells cycle by cycle, with no cell storage of its own. Behind the open
packet each internal VC queues up to ``RDP_WAIT_DEPTH`` (7) granted
packets, because a single-cell packet holds its place for seven cycles,
from the cycle after the scheduler picks it until the leaf answers its
cell. One stream of single-cell writes is then granted once a cycle
against the read-port model of the ordq testbench (``make test``,
``ordq_small_tlp_stream_p8``). The scheduler also asks for no new packet of an internal VC while the packets that the read port holds of it, open and queued, come to ``RDP_HOLD_CELLS`` (18) cells or more, counted from each packet's grant until its end cell is granted. A granted packet owns its egress credit from the grant at plane selection, and long packets queued behind one that waits for its lane keep that credit from every other leaf for the whole wait. Two 256-byte writes keep the read port busy, while a stream of single-cell packets still queues seven. The limit only delays when a TLP is offered to plane selection, so ordering is unchanged, and the packets already held need nothing from those that wait, so the egress credit argument (Egress credit) still holds. A queued packet keeps its descriptor index and
what the grant adds (egress port, plane, ack request and tag). The
read port reads one descriptor a cycle, chosen from its registers, and
holds the head and length of the packet after each open packet until the
open packet's end cell is read. A packet whose head has not been read by
then waits for it. The configuration field, the injected flag and the
link-down count are read from the descriptor when each cell is shown to the
leaf, and the release fields when it is answered. The read port reads a
cell without reserving credit. Each cycle it picks, in rotation, an open
packet whose next cell will find credit on its leaf lane when it arrives.
It keeps the leaf output of each open packet in a register, together with
whether the packet before it takes the same output. The buffer read request
is taken from the ready packets through a tree of two-way choices rather
than from the encoded pick.

The leaf publishes, per lane and internal VC, its credit count together with
the returns of that cycle. The read port registers this status before it
judges it, so no leaf output reaches the buffer read request. Per internal
VC it keeps the lane of its open packet and the start status of two
targets: that of the open packet and that of the packet queued behind it
(or of a packet handed over in that cycle), so a context that moves on to
its next packet finds the status of the new target at once. After a rewind
to a packet on another target the context waits one cycle for its status.
Because the registered count is one cycle old, the read port subtracts its
own cells still in the buffer read and the cell that the leaf answers in
the current cycle. On an uplink it counts back the cells that the leaf
granted three and four cycles earlier, because the plane returns those
credits before the new cell reaches the leaf. A wrong guess costs one
refusal. A return from a tx lane is seen one cycle later than the leaf
counts it, so on a local lane the loop seen by the read port is one cycle
longer than the hop's own five cycles.

The buffer answer goes straight into the leaf's input stage, and the
allocator grants or refuses the cell against the credit present in that
cycle, so the credit loop of the hop stays at five cycles. The answer comes
back ``FAB_RSP_LAT`` (1) cycle later. A refused cell is read again. The read
port rewinds that packet to the refused cell and drops the packet's later
cells still in the read pipeline, which carry an old epoch bit. Packets of
other internal VCs carry on, so an internal VC held at zero credit never
holds another, and an NP needs no whole-TLP reservation.

A start cell is read only when the leaf shows a lane of its output free for
the internal VC, or when the packet follows the read port's own packet on
the same lane. A lane that refuses a start cell names that input as its
next owner, and no other input may start on it until the named input has,
so no input is starved. The read port reports to the buffer every cell that
will never be read again: a granted cell, a cell passed by a discard walk,
and every cell of a broadcast once every copy's end cell has been granted.
It then releases the TLP to the ordering queue. The descriptor is freed
when the end cell is granted, and a broadcast's when every copy's end cell
has been granted.

When the open packet of an internal VC cannot start because its lane is
held, is named for another input or shows no credit, a later packet of that
internal VC can open in its place. The later packet must go to another
egress port than every packet queued ahead of it, so packets to one egress
port keep their order, and its lane must be free and show credit. The
packet right behind the head is tried first, and the two swap places in
the read port's queue. If that packet goes to the head's egress port or
cannot start, the first later packet that qualifies and whose lane showed
free a cycle earlier is moved up behind the head, and the packets it passes
each step back one slot. It then swaps with the head as above. A packet
handed over in the current cycle has not shown its lane yet and is not moved
up in that cycle. The
read port queue holds eight packets per internal VC in flops, so every slot
is compared in one cycle. A head can be passed any number of times while it
cannot start. A packet whose lane has named this input as next owner is
never passed, because the named lane refuses every other input until that
packet has started, and this is what keeps a passed head from starving.
The lane names an input a cycle after it refuses a start cell and the read
port sees the name two cycles later, so no head is passed in the three
cycles after its start cell has been refused.

The leaf keeps one lane per input and internal VC, so a read port can
have only one packet of an internal VC open at a time. A packet that stalls
in the middle, for example on an uplink whose plane holds its cells behind
another leaf's packet, therefore stops every later packet of that internal
VC at the read port until its credit returns.

A local egress port is reached through the leaf switch only. The leaf
acknowledges a local start cell that asks for it when it grants the cell,
``FAB_ACK_LAT`` (1) cycle later, so a local stream follows the same waiting
rule as a remote one.

Plane selection
---------------

For a remote egress port, ``bpsw_plsel`` decides which planes a TLP may take.
A TLP is acknowledged by its destination tx when its start cell is written
into staging, because from then on tx keeps its order. The table below
summarizes the rules. The Transaction ordering document gives their exact
conditions, the pipeline bypasses and the reasons each rule is safe.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - TLP
     - Path
   * - P with RO
     - Any plane at once, or the bound plane while another entry of its
       stream waits
   * - P without RO or IDO
     - The stream's bound plane, once no RO or IDO P of the stream is in
       flight off the bound plane
   * - P with IDO, without RO
     - Its flow's plane while the flow has TLPs in flight, otherwise any
       plane (the flow key adds the requester ID). It waits until no RO P of
       the stream is off the bound plane and, when it goes off the bound
       plane, until every older P on the bound plane has been acknowledged.
   * - NP, or Cpl, without ``pass_p``
     - Waits until every older P of the stream has been acknowledged. Then
       an NP takes any plane, and a Cpl its flow's plane while the flow has
       TLPs in flight, otherwise any plane (the flow key adds the
       transaction ID).
   * - NP with data and RO, Cpl with RO (``pass_p``)
     - No wait. The plane is chosen as in the row above.

NP and Cpl cannot simply follow the bound plane of earlier P, because they
travel in other internal VCs and can overtake P inside a plane. A Cpl with
RO still follows its transaction's flow, because completions with one
transaction ID keep their order whatever their attributes.

Acks of one plane and one internal VC return in dispatch order, while acks
of different planes do not. The stream table therefore keeps per stream the
bound plane, the number of P in flight on it, and the numbers of RO and IDO
P in flight off it (3 bits each). Each ingress port has four wait slots. A
waiting entry takes the bound-plane count as a snapshot, counts it down
with the stream's bound-plane acks, and is released when it reaches zero
and the off-bound counts it depends on are zero. While an entry of a
stream waits, no new P of that stream leaves the bound plane, so the
off-bound counts can only fall and no wait starves. The bound plane changes
only when nothing of the stream is in flight on it and nothing waits. After
reset every stream of local port i is bound to plane i modulo the number of
planes.

Under the next-leaf permutation the eight flows of a leaf must hold eight
different planes, and the score alone does not keep them apart. A flow that
waits for egress credit leaves its plane empty for a while, and a stream that
rebinds onto it meets that flow again when it resumes. Plsel therefore keeps,
per destination leaf and VC, the stream of P that holds each plane and
whether it has dispatched on it in the current tick of ``OCC_TICK_CYCLES``
(32) cycles. A stream is named by its local ingress port and the local index
of its egress port. The first stream that dispatches a P on its bound plane
while nobody holds the plane takes it. The holder lets the plane go when it
has not dispatched on it for a whole tick, which is 32 to 64 cycles after its
last dispatch. A plane is free, and open to a stream that binds or rebinds,
only when no stream at all has dispatched a P on it for a whole tick. A
second stream that still uses the plane when its holder stops therefore
keeps it closed, and takes it over at its next dispatch.

.. list-table:: Plane occupancy, per leaf
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Bits
     - Meaning
   * - ``occ_valid_r``
     - 4 x 2 x 8
     - The plane is held, per destination leaf, VC and plane
   * - ``occ_used_r``
     - 4 x 2 x 8
     - The holder has dispatched on it in this tick
   * - ``occ_owner_r``
     - 4 x 2 x 8 x 6
     - Local ingress port and local egress port index of the holder
   * - ``occ_busy_r``
     - 4 x 2 x 8
     - Some stream has dispatched on it in this or the last tick
   * - ``occ_seen_r``
     - 4 x 2 x 8
     - Some stream has dispatched on it in this tick

A stream of P without RO or IDO that holds its plane, or whose plane nobody
holds, keeps it. Any other such stream rebinds, once it is idle, to a plane
of least score among the free planes, so credit and depth decide only among
planes that no other active stream holds. When no plane is free, it rebinds
only when its bound plane is not of least score, and it takes a plane of
least score among all. A stream whose plane another stream holds while a
free plane exists is held until it drains, and then rebinds. Its own
waiting entry does not keep it from draining once that entry's count has
reached zero, because the entry would otherwise stay held for as long as
the holder dispatches. This hold
replaces the earlier hold of a stream whose bound plane showed four TLPs of
other streams in the depth estimate, which could not tell one stream on the
plane from several. Streams that are not plain P, and every choice of a TLP
that does not bind a stream, rank all planes as before. The occupancy adds
640 bits of flops to each plane selection at full size, which make synth
has not yet counted.

The flow table is direct mapped with 128 entries (``FLOW_ENTRIES``),
indexed by ``flow_hash`` of the IDO or completion flow key, each entry with a
plane and an in-flight count of at most 15. Flows that share an entry share
a plane, which only adds ordering. Only one dispatch may touch an entry per
cycle, and the dispatches still in the pipeline are forwarded to every
later read. A flow takes a new plane only when its count, including those
dispatches, is zero.

Where a rule allows any plane, plsel takes a plane of lowest score for the
internal VC and destination leaf. The score puts planes with uplink credit
in that internal VC first and then orders them by a depth estimate, the
number of TLPs with ``ack_req`` granted to that leaf on the plane and not
yet acknowledged (6 bits, held at 63). The planes of least score are
registered for every destination leaf and internal VC, from the credits and
depths of the cycle before, and so are the planes of least score among the
free planes for the P of each VC, so a request only selects its row. A grant
reaches the row only three cycles after it is decided, and until then its
plane is taken out of the row of its leaf. The requests of one cycle that
choose from the same row take the planes left in it in turn, one each, in
the rotating port order and from the lowest plane up, so eight flows that
bind at once land on eight planes. A P without RO or IDO rebinds only when a
plane is left for it. Any other choice that finds none takes the first plane
of the row, rotating from the local port index. A TLP that needs an ack is
granted only while fewer than seven TLPs of its leaf to the same egress port
await their acks (``ACK_DEPTH``).

Acks travel on a dedicated network. Every tx offers at most one ``ack_t``
a cycle to every plsel. Each plsel keeps those whose ``src_port`` is on its
leaf in one queue of ``ACK_DEPTH`` entries per remote egress port and
applies two a cycle. Applying an ack never waits, so queued acks only delay
waiting entries.

Egress credit at plane selection
--------------------------------

Every TLP that ``bpsw_plsel`` grants must be covered by egress credit of its
egress port and internal VC, whether the port is remote or local and
whether the TLP is a broadcast copy or was injected. Each plsel keeps one
entry per egress port and internal VC (192 entries at full size), with a
balance of cells and a count of the TLPs that the cells may start. The tx
needs the count because every TLP that the cells start takes a link header
credit. A grant subtracts the TLP's ``cells`` (from ``ps_req_t``) from the
entry's balance and one TLP from its count, and it needs both, so a TLP is
covered only when the balance holds its cells and the count is at least
one. Only one grant a cycle may spend from one entry. The table takes a
spend, an ask or the end of a hold in the cycle after the decision, so that
the decision and the table update each have a cycle. The decision stage
reads every entry with the change of the cycle before applied, so the next
decision sees it as if the table had taken it at once. At most one port
changes an entry in a cycle, which keeps that bypass to one match per
port.

.. list-table:: Egress credit entry (16 bits)
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``bal``
     - 5
     - Cells the leaf may still spend. A grant is at most ``ECR_ASK_MAX``
       (18) cells and an ask gives the balance back, so the balance never
       exceeds 18.
   * - ``tlps``
     - 4
     - TLPs the leaf may still start from the balance. A grant is at most
       ``ECR_ASK_MIN`` (9) TLPs and an ask gives the count back, so the
       count never exceeds 9.
   * - ``state``
     - 2
     - Idle, ask outstanding, or grant held for the asking port
   * - ``owner``
     - 3
     - Local port that sent the ask
   * - ``used``
     - 1
     - Touched since the last idle tick
   * - ``stale``
     - 1
     - Unused for a whole tick period, or recalled, due for release

When the path rule allows a TLP and its own limits leave room (ack depth,
flow count, local depth) but the balance is short, plsel sends an ask on
the channel toward the egress port's leaf. It does not ask while a request
of another port for the same entry is covered by the balance and allowed
by its own rule and limits, even if that request then loses a conflict,
because the ask gives the balance back. The ask gives back the whole
balance and its count and asks for the TLP's cells, or ``ECR_ASK_MIN`` (9)
if that is more, or ``ECR_ASK_MIN_NP`` (2) for NP. It asks for a count of
one TLP, plus one TLP for every cell that the ask adds above the TLP's own,
because the leaf may spend those cells on TLPs of one cell each. A 1-cell
write therefore asks for 9 cells and 9 TLPs, a 4-cell write for 9 cells
and 6 TLPs, and a 12-cell write for 12 cells and 1 TLP. While the ask is outstanding the
entry holds nothing, and no other TLP of the leaf can spend from it or ask
for it. When the grant arrives, its cells become the balance and are held
for the port that asked. Only a TLP of that port can spend them, and what
that TLP leaves joins the balance for every port. The hold is by port, not
by descriptor, so another TLP of the asking port to the same egress port
and internal VC may spend the grant first. A request of the asking port
that is short of the held balance, with the path rule and its own limits
allowing it, ends the hold, and the balance joins the balance for every
port. The port then asks again at once if no other port waits for the
entry, and otherwise in its turn of the round (below).
The hold must end there, because a waiting port cannot ask for an entry
held for another port, the holder cannot ask ahead of a waiting port, and
the holder's own requests keep the balance from going stale. The leaf's
path to that egress port and internal VC would otherwise stay closed.

An ask also covers a second TLP of the asking port. When a TLP of the port
other than the one that asked requests the same entry while the port's ask
is outstanding or its grant held, plsel notes that TLP's cells, and the
port's next ask for the entry is for both TLPs, provided they need no more
than ``ECR_ASK_MAX`` (18) cells together. Such an ask is for two TLPs plus
one for every cell that it adds above their cells. The note keeps the latest such
TLP, is dropped when that TLP is granted, and is not used when that TLP is
itself the one that asks. NP asks stay at one TLP. The grant of an ask that
covers two TLPs stays held for the asking port after its first spend and
joins the balance for every port only at its second spend, or at a request
of the port that is short of the rest. Otherwise the other ports of the
leaf would spend the second TLP's cells, and that TLP would ask again, and
again, while other leaves ask at a pool too small for two grants. Each port keeps one record of such an ask (the entry and a valid
bit), so a port has at most one two-TLP ask outstanding or held, and its
other asks cover one TLP each. The record is dropped at the port's first
spend from the entry, at the end of the hold, and when the entry is
released or asked for again.

The tx grants the cells that were asked for, and may grant fewer TLPs than
were asked for, but never none (section "Egress credit" under "Egress"). The
leaf then starts no more TLPs than the grant allows. An entry that is left
with cells and no count, or with a count and no cells, cannot be spent, so
the sweep (below) releases it as soon as it comes by, as if it were stale.
Every release gives back the cells and the count together, and a release
of a count without cells is legal.

With two-TLP asks, a flow of 256-byte writes from one port gets two 9-cell
TLPs for every round trip of an ask, while one TLP per ask held it to 9 cells per round trip. Under the
next-leaf permutation every egress port has one such flow, which must carry
0.74 cells a cycle at the 85 percent target.

Each channel is registered and carries at most one ask or release a cycle.
The asks of one cycle toward one leaf are taken in the rotating port order
of the decision stage, and the others are refused and asked again by
ordq. When a release and an ask want the same channel, they take turns. A
release skips an entry that a request of the same cycle asks for or could
spend from.

Ports that want the same entry take turns to ask, in rounds. Each port
keeps one record of the entry it waits to ask for, or last asked for. A port
that needs to ask but cannot, because another port's ask is outstanding or
held or because it lost the channel, records the entry as waiting. While
any port waits for an entry, only waiting ports may ask for it, and a port
that asks becomes served and may ask again only when no other port waits.
A waiting port that spends from the entry instead, because the balance
covers its TLP, becomes served too. Its record would otherwise hold off the
served ports until it was dropped, although the port no longer needs to ask.
The round ends when a port asks while no other port waits. The ports then
served for that entry wait again from their next request that is short of
credit, so every port that wants the entry asks once in each round. Without
the rounds, the port asked again first after a grant is spent would win
every time, and a port whose requests fall in the wrong cycles could wait
without bound. A record that is not renewed within a tick period is
dropped, so a port that stops asking holds off the others for at most 512
cycles.

A balance goes back to its tx when it has not been used for a whole period
of ``ECR_IDLE_CYCLES`` (256) cycles. An entry is used when a request that
the path rule allows asks for it, or when it is spent, asked for or
granted. A tick every 256 cycles marks the unused entries that hold cells
or a count as stale. One sweep per channel visits an entry a cycle and sends a
release for a stale one, so a balance is released between 256 and 512
cycles after its last use, plus up to one sweep (48 cycles at full size).
While a grant is held, only requests of the port that holds it count as
use, so a grant held for a port that does not return is released the same
way even while other ports wait for the entry.

A tx recalls the credit that the leaves keep for it with a grant message
that has ``recall`` set. Its cells and count are zero, and its leaf and
internal VC are ignored. Every plsel then marks as stale each entry of that
egress port that holds cells or a count, has no ask outstanding and has not
been used since the last recall or idle tick, held grants included, and
clears the use marks of all entries of that port. The sweep releases the
marked entries as usual, so an idle balance goes back within one pass of
the sweep after a recall, and a balance in use goes back at the next recall
if it is not used again in between. A tx that waits repeats its recall
every 32 cycles, so a balance spent less often than that goes back within
about two recalls, while one that keeps serving a stream of TLPs stays.

Plsel sends the ask when the TLP is refused for credit in its decision
stage, not when the TLP enters the scheduling window of ordq. A TLP
reaches plsel only through its path request, and asking from the window
would need a second request port from every ordq into plsel and credit
state shared between the two paths. The cost is one round trip on the
first TLP to an egress port after an idle period. The unit bench measures
it with a tx model that grants three cycles after it receives the ask
(``plsel_ecr_latency_p8``): a request is granted 8 cycles after it is first
asked when it must ask, against 2 cycles from a balance, provided the tx
answers within three cycles. The last measured zero-load latency across
leaves is 30 cycles (``top_perf_latency``), within the 36-cycle limit.

A window ask would not shorten the loop of a flow that keeps sending,
because with one ask outstanding per entry the ask for its next TLP must
still wait for the grant before it. The ask leaves plsel a cycle after the
refusal, the tx puts the grant on ``o_ecg`` four cycles later (section
"Egress credit" under "Egress"), and the balance takes it in the next cycle,
six cycles after the refusal. A flow therefore moves one ask's cells about
every seven cycles plus the cycles until ordq asks for the waiting TLP
again, which is why an ask covers two TLPs.

The tx model of the unit bench lends 24 cells per P and Cpl class and 8 per
NP class of each egress port, grants the cells of every ask in arrival
order, and takes asks from three simulated leaves. In the random tests it
grants fewer TLPs than asked in a quarter of the grants, and it recalls the
credit of a random egress port in 2% of the cycles. The bench checks every
spend, ask and release against its own copy of the balances and counts,
works out the count of every ask from the rule above, and checks that an
entry that cannot be spent, and a recalled entry that no request has used
since the recall, go back within 112 cycles at full size (two cycles for
each entry of the channel, plus 16).

Fabric
------

``bpsw_leaf`` has 16 inputs, the eight read ports and eight downlinks from
the planes, and 24 output lanes, two into each tx port and one into each
uplink. Read ports reach every output, while downlinks reach only tx
outputs. Routing is therefore up and down only, and no dependency cycle can
form. Each downlink has a 10-cell input buffer shared by the six internal
VCs, with one cell reserved per VC and at most five cells held by any VC.
The sender judges the shared cells from registered counts, so a cell
returned in one cycle is free to every VC in the next. A downlink or spine
input chooses its VC in rotation among the VCs that have a cell and credit,
and a VC that keeps waiting is passed over at most five times. A
separable allocator matches inputs to output lanes every cycle. A read port
offers one cell a cycle, so only the downlinks choose an internal VC before
each output picks an input in rotation. The order of any two inputs at an
output follows from the last winner alone, so it is known before the
requests arrive, and an input wins when no input ahead of it asks for the
same output. Lane credit, held lanes and named
owners are combined from registers ahead of the cell, which then only
selects among the results. They are tabulated per output lane and VC code,
so a read-port cell reaches the allocator through a target compare and a
VC code select. Each credit counter registers the sends and returns of a
cycle and counts them in the next, so a grant ends at a flop. Its offer
does not wait for that count. In each cycle the counter applies the returns
of the cycle and registers, per VC, whether the VC could send in the next
cycle after a send of its own, after a send of another VC that takes a
shared cell, and after neither. The registered send then selects one of the
three. A downlink packet continues only on a tx lane, so its continuation
looks only at the lane credits, never at an uplink counter. The bookkeeping
of a grant (open packets, their lanes, held lanes and the registered
starts and refusals) is prepared per input and VC before the grant, which
then only selects it.

A downlink chooses its VC one cycle ahead, so the choice is not on the
allocator's path. It judges each VC for the next cycle from registered state,
the cell being written into the buffer and the cell behind each head, and it
makes the choice twice, once for the case that the VC chosen for this cycle
is granted and once for the case that it is not. The grant only selects
between the two. Grants of other inputs in the same cycle are not seen, so a
guess can be wrong and leave the downlink idle for one cycle, but the request
that reaches the allocator is always judged from the state of its own cycle.
A spine input, with four outputs, still chooses its VC in the cycle of the
grant. A name is cleared in the cycle after its input starts on that target,
because the starts are registered before they reach the names. Other inputs
may therefore be held back from that target for one extra cycle.

The two lanes into each tx port let a tx take two cells a cycle from
different inputs, which keeps the downlinks, first-in first-out within a VC,
clear of head-of-line blocking at the load of the uniform target. Each lane
has one credit count that every internal VC shares. It starts at
``TX_LANE_CRD_INIT`` and covers only the tx write pipeline, because egress
credit has already reserved a staging cell for every cell in the fabric.
Tx returns one credit a cycle per lane as a cell leaves its write pipeline.
The count of a lane, with that cycle's return, is what the leaf publishes to
the read ports for the lane and to plane selection for the tx port (the sum
of both lanes, the same for every internal VC).

``bpsw_spine`` uses the same scheme at 4 x 4, with a 10-cell buffer on each
input, and routes by the destination leaf (``dst_port / PORTS_PER_LEAF``).
An input buffer keeps the data and a control field (end, nullify and DW
count) per cell, and one routing sideband per internal VC for the start
cell that the VC holds. A sender may therefore send a start cell only when
the previous start of its VC has left the receiving buffer, which it knows
because a VC's cells leave in order and each returns one credit. The
sideband is kept without the plane, which the receiving leaf restores from
its downlink index, and without the leaf that the buffer's position fixes
(the destination leaf on a leaf downlink, the source leaf on a spine
input). A cell starts a packet exactly when the cell before it in its VC
ended one, so the start flag is kept only in the head registers. Each
buffer then holds 10 x 256 data bits, 10 x 6 control bits and 6 x 25
sideband bits, 2,770 bits in all, and the 64 buffers hold 177,280 bits. The
rule costs throughput only for packets shorter than the five-cycle credit
loop, so one internal VC carries a stream of packets of L cells at no less
than L/5 cells a cycle for L below 5. Through leaf, spine and leaf such a
stream measured L/4 cells a cycle, and 9-cell packets one cell a cycle
(``make test``, ``spine_short_rate_l1_p8`` to ``spine_short_rate_l9_p2``).
Each VC queue is a list threaded through the slots, and the head of every
queue is kept in registers, so the allocator does not wait
for a slot read. A granted cell frees its slot at once and leaves its queue
at the next edge. In the cycle between, the buffer shows the cell behind
it, which is also held in registers, so a VC can be granted every cycle
and the grant does not reach the head registers.
The credit loop of every hop, from the allocator taking a credit to seeing
it returned, is at most five cycles, so one internal VC can run at one cell
a cycle.

No TLP enters the fabric without egress credit for all of its cells (see
Egress credit), so a cell in a leaf or spine buffer always has a staging
cell waiting at its tx, and NP stalled at one egress cannot fill the NP
buffers of the planes.

Egress
------

``bpsw_tx`` stages cells in 2 KiB, two banks of 32 cells. Each bank is a
1R1W array behind ``bpsw_ram_1r1w``, built from five ``fakeregfile_32x46``
macros side by side with the last 26 bits of the cell in flops, so a bank
holds exactly 32 x 256 bits. Both lanes write into staging in the cycle in
which their cells arrive, with no buffer in between, and the two cells of a
cycle always go to different banks. A single cell goes to the bank with
fewer cells in use, and two cells are split between the banks. The reader
reads one cell a cycle from either bank. The Type 1 to Type 0 conversion is
applied as a start cell is written.

The cells of a TLP are linked in arrival order, and the end cell of each
TLP links to the next TLP of its class, so each class is one queue of TLPs
in the order their start cells were staged. When both lanes write in one
cycle, the lane 0 cell counts as the earlier one. When a TLP starts before
the TLP ahead of it in its class has ended, the link is written when that
end cell arrives. Up to two TLPs of one class can be arriving at once, one
on each lane, and each is linked as its own chain. The reader learns the
next head of a class as it reads the end cell of the TLP before it. Per
TLP, tx keeps only the link data credits, with one code for a TLP above
the egress port's Max Payload Size. They are stored at the end cell of the
TLP before it in its class, or in a register of the class while that end
cell has not arrived, so the reader finds them together with the link and
a new head loads in one step.

The link writes of a cycle are registered and reach the link array one
cycle later, because the class of a lane's cell arrives late in the cycle
and its tail cannot also be decoded into a link entry. A link is therefore
in place two cycles after its cell arrives. The reader cannot reach a cell
sooner: a start cell that becomes a head is chosen at the earliest in the
next cycle and read in the cycle after, and every other cell is reached
through a link. A reader that catches up with a TLP still arriving
follows it two cycles behind its cells.

Tx counts the link-downs of its port as rx does. It judges the stamp of
every UR completion that the switch injected, whichever port injected it.
Such a start cell is a Cpl without data with ``STAMP_VALID_BIT`` set and
with ``cell_sb_t.inj`` set or the port's own number as ``src_port``. If its
stamp differs from the count, or the link falls in the cycle it arrives,
it is marked stale as it is staged, and at every link-down every staged
stamped completion is marked stale. The marks are two 64-bit flag vectors,
one for the stamped completions and one for the stale ones, cleared as a
cell is freed. A stale
head is dropped whenever nothing older of its VC blocks it, without a
report, and it is never offered to the link. While any cell is marked
stale, a Cpl class is not offered ahead of its head load.

Each lane has one credit counter in the leaf, shared by all internal VCs
and starting at ``TX_LANE_CRD_INIT`` (4). Tx returns one credit a lane a
cycle on ``o_crd`` for every cell it writes. The loop is four cycles: the
leaf allocates a lane in cycle t, the cell reaches tx in cycle t + 2 and is
written, the credit is on ``o_crd`` in cycle t + 3, and the leaf can
allocate with it in cycle t + 4. Four credits therefore keep one lane at
one cell a cycle, and two 17-cell writes of one class arrive side by side
on the two lanes at one cell a cycle each (``tx_lanes17_rate`` in ``make
test``). Staging room is never part of this credit, because every
cell in flight already holds egress credit (below). Tx sends at most one
ack a cycle, while two start cells can arrive in one cycle, so acks wait in
an eight-entry queue. While three or more acks wait, tx holds back its lane
credit returns and owes them. The lanes can then deliver at most eight more
cells, four each, in at least four cycles, so the queue never holds more
than seven acks.

Egress credit
~~~~~~~~~~~~~

Tx lends its 64 staging cells to the four leaves in cells per internal VC,
each grant with a count of the TLPs that its cells may start.
Each leaf's ``bpsw_plsel`` asks on ``i_ecr`` (one request or release a
cycle from each leaf), and tx registers what it takes. Tx answers on
``o_ecg``, from a register, with at most one grant every other cycle. The
pool is split as in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Part
     - Cells
     - Lent to
   * - NP allotment, per VC
     - 8 (``ECR_NP_CELLS``)
     - NP of that VC only
   * - Reserve, per P and Cpl class
     - 4 (``ECR_RESERVE``)
     - that class only
   * - Shared remainder
     - 32 (``ECR_SHARED``)
     - any P or Cpl class

A class holds what it was granted until the cells come back. A request
gives back the leaf's whole unspent balance of its port and internal VC at
once, its cells (``give``) and its TLP count (``give_tlps``), and a release
gives back both without asking. Tx
keeps the pending requests of each internal VC in arrival order, at most
one per leaf, and requests of one internal VC that arrive in the same
cycle are ordered by leaf number. Only the oldest pending request of an
internal VC can be granted, whole, only when the partner's credit covers it
(below) for P and Cpl, and only when its class can take all the
cells: an NP class within its allotment, a P or Cpl class from its reserve
and then the shared remainder. A smaller later request never passes it.
Among the internal VCs whose oldest request fits, the one whose class holds
the fewest cells is granted, and ties go in round-robin order.

The two VCs take turns at the shared remainder, weighted as on the link.
While the VC with the turn has a P or Cpl request pending, a P or Cpl
class of the other VC is granted only if the remainder still covers, after
its own request, the smallest part of the remainder that a pending P or
Cpl request of the VC with the turn needs. For 16 cycles (``TURN_HOLD``)
after each P or Cpl grant to the VC with the turn, while that VC has no
such request pending and has not yet had its weight + 1 TLPs, the same
holds for the part of the remainder that its last granted request would
need again, reckoned from what its class holds now. The turn passes to
the other VC once that VC has a P or Cpl request pending and one of the
following holds:

* The VC with the turn has been granted weight + 1 TLPs of its P and Cpl
  classes (the VC Weight fields of the port), in the cycle of the last
  grant or later. A grant of more than 17 cells (``MAX_TLP_CELLS``) with a
  count of two or more counts as two TLPs, because only an ask for two TLPs
  is that large.
* The VC with the turn has had no request pending and no grant for 48
  cycles (``TURN_IDLE``), so it is idle.
* The VC with the turn has asked for 128 cycles (``TURN_WAIT``) without a
  grant.

A leaf has only one request outstanding per internal VC, so a VC fed from
one leaf has nothing pending for a round trip after each grant. The turn
therefore stays with it over that gap. Passing it at once would hand every
other grant to the other VC and split the credit evenly. The hold keeps
the cells of the next request over the first 16 cycles of the gap. Without
it the other VC would be lent those cells at every gap, and a VC whose
leaf asks for one TLP at a time, as a leaf with a short round trip to the
egress port does, would find the remainder taken at each ask and fall
behind its weight. A VC that asks less often than once in 16 cycles,
because it has less traffic than its share, holds nothing for the rest of
each gap, so the other VC is still lent what it leaves. Counting TLPs
rather than grants keeps the split when the leaves of one VC ask for two
TLPs at a time and those of the other for one.

Every P and Cpl grant counts against the turns, except one made while the
turn is idle. A VC is charged, up to 3 TLPs (``DEBT_MAX``), for the TLPs
that it is granted beyond weight + 1 in its turn, after its turn is done,
and while the other VC holds its turn. The charge counts toward the VC's
next turns, and a turn that starts with weight + 1 TLPs or more owed ends
at once. A grant to the VC without the turn that fits beside the needs of
the turn would otherwise come on top of its weighted share.

A P or Cpl class whose oldest request is not covered (below) does not
count as pending, and NP classes take no part in the turn. Without the turn, credit is split
evenly whatever the weights. The VC with the smaller weight then keeps
TLPs staged that leave only one turn in several, while the other VC has
too little credit in flight to keep a TLP staged at each of its turns, and
its rounds end early. With the turn, the credit of each VC follows its
share of the link, also when each VC is fed from a single leaf
(``tx_vc_weights_3to1_leaf``, ``tx_vc_weights_2to1_leaf``), and a VC
with less traffic than its share still leaves the rest of the link to the
other VC (``tx_vc_weights_light_leaf``). The shares also follow the
weights when the leaves of one VC ask for two TLPs at a time and those of
the other for one (``tx_vc_weights_3to1_mixed``,
``tx_vc_weights_3to1_mixed_vc0``, ``tx_vc_weights_2to1_mixed_vc0``). The
128-cycle wait bounds the
hold on the other VC when the cells that the VC with the turn needs cannot
leave, for example because its partner holds its credits at zero.

A large request must not wait behind smaller requests of other classes. An
18-cell ask of a class that holds only its reserve needs 14 cells of the
remainder, while a 9-cell ask of a class whose reserve is in use fits once 5
are free, so with such asks arriving faster than the link drains them the
large one would never fit. Tx therefore keeps one claim on the remainder.
When the oldest request of a P or Cpl class has not fitted for 32 cycles
(``CLAIM_WAIT``) and its class holds nothing beyond its reserve, that class
takes the claim if it is free, the classes taking it in turn. While the
claim stands, another P or Cpl class is granted only if the remainder still
covers the claimant's request after its own, and the claimant is granted as
soon as it fits, which drops the claim. Unless the VC with the turn is
idle (as for ``TURN_IDLE`` above) or has been granted its weight + 1 TLPs,
only a class of that VC takes the claim, so that the VC with the smaller
weight does not claim between its turns and hold off the other VC. The
claimant is not held back by the turn, so a claim that still stands when
the turn passes does not leave both VCs waiting for each other. The
claimant needs at most 14 cells of the remainder, so it waits at most until that many staged cells of other
classes have left (``tx_ecr_shared_wait``). The wait before a claim keeps a
request that would fit a few cycles later, as credit comes back, from
holding off the other classes while their staged TLPs drain. A class that
holds part of the remainder never claims, and a claimant whose request is no
longer covered drops the claim.
Whether a request fits is registered, and a grant is never made in the
cycle after another, so every fit that a grant uses already counts the
grant before it. At an idle port the grant is on ``o_ecg`` four cycles
after the request was on ``i_ecr``.

The partner can stop returning the credits of a class at any time, and a
cell lent beyond its credit then stays in staging or in the fabric for as
long as the partner waits. Tx therefore lends a P or Cpl class freely what
the partner's credit already covers, and beyond that only a bounded part
of the shared remainder. Every cell lent within credit can leave, so a
stall of one class never keeps more than that bound of the credit that
another class needs. This holds for any window down to one header and 32
data credits, for header and for data stalls, and with or without VC1.

To judge the cover, tx counts for every P and Cpl class the TLPs that the
cells it has lent may still start (``T``) beside the lent cells (``L``).
Every request asks for a TLP count as well as cells, one for each TLP it is
for and one for each cell beyond theirs, and every grant gives a count,
which the leaf spends one TLP at a time (Egress credit at plane
selection). ``T`` rises by the count of each grant, falls by the count that
each request or release gives back, and falls by one when a TLP of the class
leaves staging, sent or dropped. That departure reaches ``T`` in the cycle in
which its consumption reaches the partner's available counts, never before.

With ``H`` header and ``D`` data credits available from ``bpsw_tx_fc``, a
request for ``a`` cells and ``k`` TLPs is covered when both of the following
hold (a count whose infinite flag is set always passes):

* ``T + k <= H``
* ``min(2 (L + a), 32 (T + k)) <= D``

A cell carries at most two data credits (``CELL_DATA_MAX``), and no TLP
that takes credit carries more than 32 (``TLP_DATA_MAX``), because the
largest Max Payload Size is 512 bytes and tx drops a larger TLP without
sending it. The cells are always granted whole. The count is the one asked
for if it is covered, and otherwise the largest smaller count that is
covered, so a leaf that asks nine TLPs for a single-cell TLP still gets one
from a one-header window.

A class whose lent TLPs its partner's credit does not cover may keep what
it holds, and so may the Cpl class of a VC whose P class is in that state,
because a completion waits behind every P of its VC staged ahead of it. A
request that not even one TLP covers, or a Cpl request behind such a P
class, is granted for one TLP only while the classes that
may keep their cells then hold at most 18 cells of the remainder beyond
their reserves (``STALL_SHARED``, ``ECR_SHARED`` less ``ECR_ASK_MAX`` plus
``ECR_RESERVE``). Every other class can then still reach an 18-cell ask
from its reserve once the cells that can leave have left. Such a request
counts as neither pending for the turn nor as a claimant. Lending a
stalled class that much lets a broadcast copy or a write for a port whose
partner holds its credits wait in that port's staging instead of holding
every later TLP of its ingress queue (``top_bcast_vc1_held``,
``top_bcast_vc_off``).

While the port is contained or its link is down, tx drops every staged TLP
without taking credit, so it lends as if every count were infinite. NP
needs no cover, because it is lent only its own allotment.

The data bound counts two credits a cell, so it can find a TLP uncovered
that the partner's data credits would carry, for example a TLP without
data, such as a message or a UR completion, while fewer than two credits a
cell remain. Such a TLP is then lent only within the bound above, so it
waits while other classes that stall hold that bound
(``tx_ecr_dataless_wait``).

The leaves may keep what they were lent without spending it. When the
oldest request of a P or Cpl class has waited 32 cycles (``RECALL_WAIT``)
and is covered but does not fit, or would be covered if ``T`` and ``L``
counted only what is staged, tx sends a recall on ``o_ecg`` in a cycle
without a grant, at most once every 32 cycles while the request waits.
Every leaf then releases each balance of that port that it has not used
since the last recall or idle tick (Egress credit at plane selection). A
balance that a class keeps for one small TLP every few hundred cycles
therefore goes back while another class waits, and a balance in use keeps
serving its TLPs.

Credit comes back to the pool when a staged cell leaves staging (sent,
dropped or nullified), a cycle after it is freed. For every TLP tx counts
the cells granted for it by ``tlp_cells`` of its start cell's header, the
rule the leaf spends by, and a cycle after the end cell it returns the
granted count less the cells staged. A TLP that rx closed early with a
synthetic end cell therefore loses no credit. A port that is contained or
whose link is down drops what is staged and so keeps returning credit, while
the leaves keep what they were lent until they spend or release it.

The two banks limit what can be lent. With ``u0`` and ``u1`` cells in use
in the two banks, tx lends only while the cells held by all classes, plus
the request, stay within 64 less ``max(|u0 - u1| - 1, 0)``. Cells lent and
not yet staged then never exceed twice the free cells of the fuller bank
plus one, so two cells that arrive together always find room in both banks,
and a bank that is full never meets more than one cell. The single-cell rule
of the writer keeps the banks close to even. How often the rule holds back
a grant has not been measured.

Per port, ``make synth`` counts 16,384 bits of staging (ten
``fakeregfile_32x46`` macros and 1,664 bits of flops) and 1,232 bits of
per-TLP arrays over 64 bits: cell and class links (384), link data credits
(384), the last cell written per lane and class (72), the ack queue (176)
and the partner's data credit limit, used and available counts (72 each).
The per-TLP arrays are 208 bits above the 1,024 bits a port of the storage
table allows. The NP
origin queues (two of 64 bits, eight entries per VC of ingress port and its
link-down count, bounded by the NP allotment) and seven vectors of one bit per staging cell (448 bits: the
link, end and nullify flags, the free map, the two P marks and the group
flag) are 64 bits or less each, so the count, which takes arrays over 64
bits, leaves them out. The lender keeps the cells asked by each pending
request (120 bits, counted in the egress credit line) and the leaf order of
each internal VC (48 bits).

Tx sends the ack when a start cell with ``ack_req`` is written. Within a VC
it applies the ordering rules of the section "Egress" of the Transaction
ordering document across its P, NP and Cpl queues. P is never held by NP or
Cpl, and Cpl keeps arrival order. An NP (or Cpl) that arrives while a P of
its VC is queued, with no NP (or Cpl) arrived since that P, marks the
youngest queued P and starts a group. Every NP (or Cpl) of a group waits
until its marked P has left. Tx counts, per VC and class, the queued marked
P and the queued group starts. Groups leave in order, so a head that starts
a group waits exactly while the two counts are equal. No count of P ahead
is kept per entry and no sequence number is compared. As built, tx never
lets an NP or Cpl pass an older P, even with ``pass_p``, because the start
cell does not carry that flag. This is stricter than the ordering table
requires and costs only throughput.

A TLP is started only when the partner's header and data credits for its
class cover it, and it is sent by cut-through once its start cell is
staged. When a TLP ends with ``nullify``, tx gives back the link credits it
counted for it. A weighted round robin with the port's weights chooses
between the VCs. A round gives the current VC up to its weight field plus
one TLPs and ends early when that VC has no TLP ready while the other has
one. The next TLP of a class is offered in the cycle in which the reader
passes the end of the TLP before it, before its head is loaded, so a class
can send back to back. An NP or Cpl that starts an ordering group is not
offered early, because its blocked flag is known only once it is loaded,
and it starts a cycle later. Within a VC a class whose TLP is wholly staged
is preferred over one still arriving. Every leaf and spine output
arbitrates round robin among inputs. Tx drops and logs a TLP above the
egress port's Max Payload Size, and it handles TLPs for a contained or down port (P and Cpl dropped,
NP reported to ``bpsw_err`` for a UR completion). An NP or Cpl is dropped
only once no older P of its VC is queued, like a send. An
``EV_CONTAIN_NP`` event carries the NP's ingress port and the link-down
count from its start cell's sideband (``src_port``, ``link_gen``), whether
the NP is dropped from staging or lost on the link at a link-down. Other
events of tx leave both at zero. Tx registers
the drain queue's ready and counts only reports already seen by it, so a
contained port reports at most one NP every five cycles. P and Cpl keep
being dropped while NPs wait for drain room.

The choice of the next TLP uses the registered credits of each class head
and registered available link credits. It is registered, and the reader
starts the TLP in the next cycle. The consumed counters are updated a
cycle after the choice, so a class is not chosen in the cycle after it was
chosen, and one class of single-cell TLPs leaves at most one TLP every two
cycles. The reader judges the room in the three-beat output queue from
registers, as if no beat left in that cycle, so neither the choice nor the
reader waits on ``i_tx_ready``. A beat read into an empty output queue goes
to the link in the same cycle. The tx share of the zero-load latency stays
at four cycles, as the test ``tx_latency`` of ``make test`` measures.

Configuration and errors
------------------------

``bpsw_cfg`` holds the configuration space of every port function: the
Type 1 header with bus numbers, the 32-bit memory window and the 64-bit
prefetchable window (there is no I/O window), the PCI Express capability,
the Virtual Channel capability with the TC-to-VC map, and the routing and
arbitration registers of the vendor-specific capability. Configuration
requests reach it from port 0's ordq, and its completions enter the switch
through leaf 0's ``bpsw_err`` and port 0's rx. The routing and control
fields of all ports go to every unit as ``port_cfg_t``.

``bpsw_route`` applies peer-to-peer redirect and source validation. Each
``bpsw_err`` holds the error status, header log, counters and containment
state of its leaf's ports, takes error events from their rx and tx, and
synthesizes UR completions through the injection input of the port that
must send them. The instance on leaf 0 also holds the MSI registers and
sends the MSI write through port 0. The register map is in the
Configuration registers document.

Pipelines and latency
---------------------

At the slow ASAP7 corner a 32-bit add takes 1.1 ns of the 1.67 ns cycle, so
every wide compare, adder or priority encoder gets a register stage of its
own. The budget for zero-load cut-through across leaves is below. The test
``top_perf_latency`` of ``make test`` measures the latency against the
limit of 36 cycles. It measured 33 cycles at full size before the leaf and
spine dropped their output registers, which take three cycles off the path
across leaves.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Stage
     - Cycles
   * - Rx input register and decode
     - 2
   * - Route lookup (64-bit window compares, port encode)
     - 3
   * - Ordq enqueue and select
     - 3
   * - Plane choice
     - 2
   * - Buffer read (bank request, SRAM, register)
     - 3
   * - Leaf allocation and crossbar
     - 2
   * - Uplink and spine
     - 3
   * - Downlink and leaf
     - 3
   * - Tx staging, arbitration and output
     - 4
   * - Total
     - 25

Throughput rests on the fabric speedup of 32 to 26.25 bytes a cycle, which
is 1.15 for 256-byte writes (nine cells for 272 bytes), on the eight-entry
window, the two lanes into each tx and plane balance. With uniform random
destinations each uplink and downlink carries about 0.62 cells a cycle at
the 92 percent target. With every port sending to the next leaf, each
uplink carries 0.74 cells a cycle at the 85 percent target, provided the
eight flows of a leaf hold eight different planes.

Unit boundaries
~~~~~~~~~~~~~~~

``make synth`` times every unit on its own, against a virtual clock that
stands for the flops of the neighbouring units (``syn/bpsw.sdc``). A port
that the table below does not name gets 30 percent of the cycle (500 ps) as
its input or output delay. A crossing in the table is split at one time
after the clock edge. The driving unit must present its outputs by the
split and the receiving unit has the rest of the cycle, so the two budgets
add up to the period. The split comes from the boundary figures that
``make synth`` prints for each unit with its port delays at zero: the
arrival of an output, and the need of an input, which includes the 20 ps
clock uncertainty. The split is set from the measured side and rounded to
10 ps in its favour. A need leaves the driver the rest of the cycle, and an
arrival, with the uncertainty, leaves the receiver the rest. The other
unit's own ``make synth`` then checks its share.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Crossing
     - Arrival (ps)
     - Need (ps)
     - Split (ps)
   * - Leaf status to read port (``o_start``, ``o_rp_crd``, ``o_rp_open``)
     - 1,162.0
     - 316.5
     - 1,350
   * - Leaf answer to read port (``o_rp_rsp_valid``, ``o_rp_rsp_grant``)
     - 103.1
     - 720.7
     - 1,020
   * - Read port to buffer read request (``o_rd_valid``, ``o_rd_ptr``, ``o_rd_skip``)
     - 1,060.3
     - not measured
     - 1,080
   * - Plane decision to the ordering queue (``o_rsp_valid``, ``o_rsp``)
     - not measured
     - 940.6
     - 690
   * - Leaf uplink to spine input (``o_up_valid``, ``o_up_cell``)
     - 358.7
     - 890.3
     - 770
   * - Spine output to leaf downlink (``o_valid``, ``o_cell``)
     - 572.6
     - 972.1
     - 600
   * - Leaf lanes to tx staging (``o_tx_valid``, ``o_tx_cell``)
     - 753.1
     - 848.3
     - 780

The measured figures are from ``make synth`` of ``bpsw_ordq``,
``bpsw_spine``, ``bpsw_leaf`` and ``bpsw_tx``. Every leaf arrival and need
in the table falls within the leaf's share. The leaf's arrival on its tx
lanes and the tx need add up to 1,601.4 ps. The split follows the leaf,
because its lanes leave the crossbar unregistered, and ``bpsw_tx`` meets
its share with 38.7 ps to spare (the VC of a lane's cell to the class
counts). The tx need of ``i_valid`` is 737.8 ps.
The split of the leaf answer was set from an earlier need of 643.3 ps, and
``bpsw_ordq`` now needs 720.7 ps, so it misses its share by 73.7 ps.
The read-port cells into the leaf (``i_rp_valid``, ``i_rp_cell``) keep the
500 ps budgets.

Storage
-------

Storage counts SRAM macro bits and flop arrays over 64 bits against the
5 Mbit (5,242,880 bits) target. Every flop array over 64 bits counts,
whatever its write pattern, so an array of per-stream counters written at
fixed indices counts like a RAM. Each row below is a cap that its arrays are
sized from. ``make synth`` counts every unit from its own synthesized netlist
at full size, multiplies the count by the unit's instances and prints the
figure beside its row. A unit without a netlist count fails the target, and
a row over its line is entered in the known-issues list even when the total
passes.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Array
     - Planned (bits)
     - Units
   * - Leaf buffer SRAM, 4 x 128 KiB
     - 4,194,304
     - buf
   * - Tx staging SRAM, 32 x 2 KiB
     - 524,288
     - tx
   * - Buffer unit links, nullify marks and free lists, 4 x 2,048 units x 9 bits
     - 73,728
     - buf
   * - Fabric input buffers, 64 x 10 cells of data and per-cell control, with
       the routing sideband once per packet
     - 176,000
     - leaf, spine
   * - Tx per-TLP arrays, 32 x 1,024
     - 32,768
     - tx
   * - Egress credit: plsel balances and requests, tx pending requests
     - 12,000
     - plsel, tx
   * - Ordq descriptors, scheduling windows, read-port queues and P-ahead
       state, 32 x 4,700
     - 150,400
     - ordq
   * - Plsel stream and flow tables, 4 x 10,240
     - 40,960
     - plsel
   * - Error logs and queues, configuration arrays
     - 12,000
     - err, cfg
   * - Other leaf and spine arrays (credit and lane state)
     - 16,000
     - leaf, spine
   * - Total
     - 5,232,448
     -

The margin is 10,432 bits, so every array is sized from this table and not
rounded up. The read ports hold no cell storage, because a refused cell is
read again from the buffer. The arrays of a unit that no row names, such as
the receive port's context pipeline, are printed as a row of their own with a
cap of zero. A flop that synthesis copies to share out a heavy load counts
with the register whose input it shares. A flop that synthesis leaves
without a name is placed by the source line of the process that writes it.
It counts outside the arrays when none of the registers written there could
pass 64 bits with it, and the count fails otherwise. A flop with neither a
name nor a source line (synthesis makes a few in the error unit) cannot be
placed at all and counts as array storage, which can only overstate the
total. The staging flops that
sit beside the tx register files count in the staging row.

A vector declared with one range is an array when any assignment writes it,
or its ``_nxt`` twin, one bit or one indexed slice at a time (``used_r[d]``,
``cnt_r[i*W +: W]``), at a fixed index or not. A per-descriptor flag vector
therefore counts, while a wide register that is always written whole, such as
a pipeline register or a logged header, is a single entry and does not.
``make synth`` prints those single-entry registers over 64 bits on a line of
their own below the rows, so that you can see what the count leaves out.

The leaf and the spine keep no output register. A granted cell is read from
its input register or downlink buffer in the next cycle and leaves through
the crossbar multiplexer, and the spine input buffer or tx staging that
takes it registers it on arrival. The leaf's other arrays are then its
read-port input registers (8 x 296 bits) and its lane, owner and refusal
state. A read port asks for one internal VC a cycle, so it keeps one
refusal target, while a downlink keeps one per internal VC because all six
of its heads can be refused in one cycle.

Unit connections
----------------

Unit ports are defined in the RTL. The table lists the connections between
units that ``bpsw_top`` makes. Every unit runs on ``i_clk`` and takes
``i_rst_n`` directly.

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - From
     - To
     - Content
   * - ``bpsw_rx``
     - ``bpsw_route``
     - Route request (``route_req_t``), answered with ``route_rsp_t``
       exactly ``ROUTE_LAT`` (3) cycles later, one lookup a cycle per lane
   * - ``bpsw_rx``
     - ``bpsw_buf``
     - Write port: valid, sop, eop, nullify and data. The start-cell
       pointer (``buf_ptr_t``) returns ``BUF_HEAD_LAT`` (1) cycle after the
       start beat.
   * - ``bpsw_buf``
     - ``bpsw_rx``
     - Units held per port
   * - ``bpsw_rx``
     - ``bpsw_ordq``
     - Enqueue: valid, ingress VC and ``desc_t``, without ready
   * - ``bpsw_ordq``
     - ``bpsw_rx``
     - Release (``rel_t``) of a stored TLP's storage and descriptor
   * - ``bpsw_ordq``
     - ``bpsw_buf``
     - Read port: pointer and skip, with a ready in the same cycle. The
       unit's link returns ``BUF_LINK_LAT`` (1) cycle after an accepted
       read, the cell and the unit's nullify mark ``BUF_RD_LAT`` (2) cycles
       after. Done cells, at most one a cycle.
   * - ``bpsw_ordq``
     - ``bpsw_plsel``
     - Path request (``ps_req_t``, with the TLP's length in cells, which
       plsel spends from its egress credit), answered with ``ps_rsp_t``
       ``PS_LAT`` (2) cycles later
   * - ``bpsw_ordq``
     - ``bpsw_leaf``
     - Read-port cells (``cell_t``), without ready
   * - ``bpsw_leaf``
     - ``bpsw_ordq``
     - Grant or refusal of each read-port cell ``FAB_RSP_LAT`` (1) cycle
       later, the input's open packets and lane credit per internal VC, and
       the start status (``fab_start_t``) of every leaf output and internal
       VC
   * - ``bpsw_ordq`` (port 0)
     - ``bpsw_cfg``
     - Configuration request cells and their link-down counts, with ready
   * - ``bpsw_leaf``
     - ``bpsw_plsel``
     - Acks (``ack_t``) of local start cells, ``FAB_ACK_LAT`` (1) cycle
       after the grant, credit per tx port, uplink and internal VC, and the
       uplink cells
   * - ``bpsw_leaf``
     - ``bpsw_spine``
     - Uplink cells, and credit pulses per internal VC in return
   * - ``bpsw_spine``
     - ``bpsw_leaf``
     - Downlink cells, and credit pulses per internal VC in return
   * - ``bpsw_leaf``
     - ``bpsw_tx``
     - Two lanes of cells, and one credit pulse per lane in return
   * - ``bpsw_tx``
     - every ``bpsw_plsel``
     - Acks (``ack_t``), at most one a cycle per tx
   * - every ``bpsw_plsel``
     - ``bpsw_tx``
     - Egress credit requests and releases (``ecr_req_t``), one a cycle per
       leaf pair
   * - ``bpsw_tx``
     - every ``bpsw_plsel``
     - Egress credit grants and recalls (``ecr_grant_t``), at most one a
       cycle per tx, beside the acks
   * - ``bpsw_rx``, ``bpsw_tx``
     - ``bpsw_err``
     - Error and message events (``err_ev_t``)
   * - ``bpsw_err``
     - ``bpsw_rx``
     - Injected TLPs (``inj_t``) with ready, and the end of a UR completion
   * - ``bpsw_err``
     - ``bpsw_tx``
     - Room in the containment drain queue
   * - ``bpsw_cfg``
     - ``bpsw_err`` (leaf 0)
     - Configuration completions (``inj_t``) with ready
   * - ``bpsw_cfg``
     - every unit
     - ``port_cfg_t`` of every port
   * - ``bpsw_cfg``
     - every ``bpsw_err``
     - Register access to error status, logs, containment control and MSI,
       with read data from each
   * - every ``bpsw_err``
     - ``bpsw_cfg``
     - Containment state per port
   * - every ``bpsw_err``
     - ``bpsw_err`` (leaf 0)
     - Interrupt summary per port, INTx lines, and the PME_TO_Ack gather
       (acknowledged, and every member acknowledged)
   * - ``bpsw_err`` (leaf 0)
     - every ``bpsw_err``
     - Gather state of PME_TO_Ack (open, clear)

Changes after review
--------------------

The design differs from the reviewed plan in the points below. The review
rows are in the Design review document.

.. list-table::
   :header-rows: 1
   :widths: 45 45 10

   * - Change
     - Reason
     - Row
   * - Each port owns a group of banks with free lists, and a link may
       jump to any bank of the group with a free row.
     - With strictly consecutive banks, a TLP admitted against credits
       could find no place when the free rows sit in a few banks. The
       reservations already divide the leaf's cells among its ports, so a
       private group costs no capacity and removes bank conflicts between
       ports.
     - S1
   * - One staging cell per class is kept for the oldest incomplete TLP,
       given out through per-lane credits.
     - Two TLPs of one class on the two lanes could fill the class with
       partial TLPs that wait on each other.
     - S2
   * - Tx gives back the link credits of a TLP that it ends nullified.
     - Every nullified TLP would otherwise lose link credits for good.
     - S3
   * - A read port keeps one open packet per internal VC, and only NP
       reserve the credits of the whole TLP.
     - A VC0 write stalled in the middle of a TLP stopped VC1 and every
       other class of its ingress port.
     - S4
   * - Both credit directions restart at a link-down, and the advertisement
       is held after link-up until the port's free cells and descriptors
       can back it.
     - Counters and stored TLPs were not handled when a link came back.
     - S5
   * - NP keeps one header and two data credits in every enabled VC.
     - One data credit cannot admit a 128-bit CAS.
     - S6

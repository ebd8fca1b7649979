Interface
=========

Baffin-PSW is seen from outside as ``bpsw_top``, a switch of ``NUM_PORTS``
x4 ports on one core clock. Port 0 is the upstream port and every other port
is a downstream port. Each port connects to a data link layer (DLL) model
through a receive interface, a credit advertisement, a transmit interface,
the partner's credits and a link-up input. This document gives what you see
at those ports. The rules for the order in which TLPs leave are in the
Transaction ordering document, and the configuration space and the
vendor-specific capability are in the Configuration registers document.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ``PORTS_PER_LEAF``
     - 8
     - Ports on each of the four leaves. Set it to 2 for short regressions.
   * - ``NUM_PLANES``
     - 8
     - Fabric planes. Set it to 2 for short regressions.

``NUM_PORTS`` is ``4 * PORTS_PER_LEAF``. Port p sits on leaf
``p / PORTS_PER_LEAF``. The parameters change only the number of ports and
planes. Every rule in this document holds for every size.

Signals
-------

Every port signal is a packed array indexed first by port number. Credit
signals are further indexed by VC (0 or 1) and then by class, with P = 0,
NP = 1 and Cpl = 2.

.. list-table:: Clock, reset and link
   :header-rows: 1
   :widths: 22 8 25 45

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Core clock, 600 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_link_up``
     - in
     - ``[NUM_PORTS]``
     - The port's link is up (data link layer up).

.. list-table:: Receive interface, DLL to switch
   :header-rows: 1
   :widths: 22 8 25 45

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_rx_valid``
     - in
     - ``[NUM_PORTS]``
     - A beat is present.
   * - ``i_rx_sop``
     - in
     - ``[NUM_PORTS]``
     - First beat of a TLP.
   * - ``i_rx_eop``
     - in
     - ``[NUM_PORTS]``
     - Last beat of a TLP.
   * - ``i_rx_data``
     - in
     - ``[NUM_PORTS][255:0]``
     - Beat data.
   * - ``i_rx_dw_cnt``
     - in
     - ``[NUM_PORTS][3:0]``
     - Valid DW in an end beat (1 to 8). It must be 8 on other beats.

.. list-table:: Credit advertisement, switch to DLL
   :header-rows: 1
   :widths: 22 8 25 45

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_fc_hdr``
     - out
     - ``[NUM_PORTS][2][3][7:0]``
     - Cumulative header credit limit per VC and class.
   * - ``o_fc_data``
     - out
     - ``[NUM_PORTS][2][3][11:0]``
     - Cumulative data credit limit per VC and class.

.. list-table:: Transmit interface, switch to DLL
   :header-rows: 1
   :widths: 22 8 25 45

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``o_tx_valid``
     - out
     - ``[NUM_PORTS]``
     - A beat is offered.
   * - ``o_tx_sop``
     - out
     - ``[NUM_PORTS]``
     - First beat of a TLP.
   * - ``o_tx_eop``
     - out
     - ``[NUM_PORTS]``
     - Last beat of a TLP.
   * - ``o_tx_nullify``
     - out
     - ``[NUM_PORTS]``
     - The TLP ending with this beat is nullified. Asserted only with
       ``o_tx_eop``.
   * - ``o_tx_data``
     - out
     - ``[NUM_PORTS][255:0]``
     - Beat data.
   * - ``o_tx_dw_cnt``
     - out
     - ``[NUM_PORTS][3:0]``
     - Valid DW in an end beat (1 to 8), 8 on other beats.
   * - ``i_tx_ready``
     - in
     - ``[NUM_PORTS]``
     - The DLL takes the offered beat.

.. list-table:: Partner credits, DLL to switch
   :header-rows: 1
   :widths: 22 8 25 45

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_pc_hdr``
     - in
     - ``[NUM_PORTS][2][3][7:0]``
     - Partner's cumulative header credit limit per VC and class.
   * - ``i_pc_data``
     - in
     - ``[NUM_PORTS][2][3][11:0]``
     - Partner's cumulative data credit limit per VC and class.
   * - ``i_pc_hdr_inf``
     - in
     - ``[NUM_PORTS][2][3]``
     - The partner advertises infinite header credits for the class.
   * - ``i_pc_data_inf``
     - in
     - ``[NUM_PORTS][2][3]``
     - The partner advertises infinite data credits for the class.

Beat layout
-----------

Both the receive and the transmit interface carry a TLP as a sequence of
256-bit beats in the layout below, which is also the internal cell layout.
The header always occupies four DW, and a 3-DW header is followed by one DW
of zero.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Beat
     - Bits
     - Content
   * - First
     - ``[127:0]``
     - Header DW0 to DW3. DWn is in bits ``[32n+31:32n]``, each DW in the
       bit order of the header diagrams, so DW0 bits ``[31:29]`` are Fmt.
   * - First
     - ``[255:128]``
     - Payload DW0 to DW3 (TLP DW4 to DW7).
   * - Each further beat
     - ``[255:0]``
     - The next eight payload DW. Payload byte i of a beat is in bits
       ``[8i+7:8i]``, counting from the first payload byte in that beat.

The digest, when TD is set, is the DW after the last payload DW. A TLP of
L payload DW and a digest of T DW (0 or 1) has ``4 + L + T`` DW and takes
``ceil((4 + L + T) / 8)`` beats, from one beat for a read to 17 beats for a
512-byte write with digest. The DW count on the end beat is
``((4 + L + T - 1) mod 8) + 1``. A read has a DW count of 4 on its only
beat.

Receive interface
-----------------

The DLL presents a TLP only after it has checked the TLP's LCRC, so the
interface has no ready and the switch never refuses a beat. The DLL must
follow these rules:

* The beats of one TLP arrive on consecutive cycles. ``i_rx_valid`` may be
  low only between TLPs.
* The first beat has ``i_rx_sop`` set and the last has ``i_rx_eop`` set.
  A one-beat TLP has both.
* A TLP is sent only against credits that the switch advertises (see
  `Credit advertisement`_).
* Nothing is sent while ``i_link_up`` of the port is low or while
  ``i_rst_n`` is low. A beat presented then is discarded.

A TLP whose beat count or end-beat DW count disagrees with its header is
malformed (see `Errors`_).

Credit advertisement
--------------------

The switch advertises flow-control credits per VC and class in the usual
PCIe units (one header, 16 data bytes) as cumulative limits, 8 bits for
headers and 12 bits for data. A limit counts modulo 256 or 4096 the credits
granted since the last restart (see `Link down and link up`_). Between
restarts the limits only grow. Room for growth comes back as the cells and
descriptors of received TLPs are freed, which happens once a TLP has been
read out of the packet buffer or discarded.

The DLL on the partner side must use the limits as a PCIe transmitter does:

* A TLP needs one header credit and ``ceil(L / 4)`` data credits of its VC
  and class, where L is its payload in DW. The digest needs no credit.
* The partner keeps consumed counters (header and data, per VC and class)
  that start at zero at every restart. It may start a TLP that needs n
  credits only when ``(limit - (consumed + n)) mod 2^W`` is at most
  ``2^(W-1)``, for both header and data, with W = 8 or 12.
* The VC of a TLP is given by its TC through the port's TC-to-VC map
  (the Virtual Channel capability in the Configuration registers document).
  TC0 always maps to VC0, and both ends of the link must enable VC1 alike.
* The partner counts a TLP at its first beat.

The switch never advertises infinite credits. The outstanding credits
(limit minus consumed) of all six classes of a port, together with the
TLPs the port still holds, are always backed by its reservation of 506
buffer cells and 66 descriptors. The switch counts this in half cells:
three for each header, outstanding or held, one for each outstanding data
credit, and ``2c - 3`` for each held TLP of c cells (c > 1). Three half
cells a header cover a TLP whose digest takes a cell of its own. The buffer
stores TLPs in two-cell units, and a TLP starts in the free cell of the
unit where the previous one ended. When the TLP on one side of such a unit
leaves first, the unit stays held until the other leaves too. The switch
measures the cells held that way and keeps them out of the room it
advertises until their units are freed. A TLP sent within the advertised
credits is therefore never lost for lack of space.

Every class of an enabled VC holds at least its minimum, counting its
outstanding credits and its stored TLPs together, and this minimum is also
the advertisement after reset and after every link-up.

.. list-table:: Advertisement per class (headers / data credits)
   :header-rows: 1
   :widths: 25 25 25 25

   * - Class
     - Minimum
     - Ceiling
     - Note
   * - P
     - 1 / 32
     - 48 / 752
     - the ceiling covers an 800 ns loop of 256-byte writes
   * - NP
     - 1 / 2
     - 8 / 16 on VC0 while VC1 is disabled, else 7 / 16
     - two data credits admit a 128-bit CAS
   * - Cpl
     - 1 / 32
     - 48 / 752
     -

The outstanding credits of a class that has received a TLP within the
last 480 cycles (800 ns) are topped up toward its ceiling, and those of an
idle class only toward its minimum. A class of a disabled VC is not
active, and after VC1 is enabled its classes count only the TLPs received
since then. Whether a TLP dropped as malformed
makes its class active is free. While more than one P or Cpl class of
the port is active in that sense, each of them is topped up instead toward
the smaller of two targets, separately for headers and data. The first is
its share of the reservation from the table below. The shares split the
room above the minimums of the four P and Cpl classes evenly, after NP has
taken its UR limit of eight headers and 16 data credits on each VC. The
second is its minimum plus twice the credits it received in the current
and the previous block of 256 cycles, counted from reset. A class that
sends little therefore holds little when it goes idle.

.. list-table:: Share of an active P or Cpl class
   :header-rows: 1
   :widths: 50 50

   * - Active P and Cpl classes
     - Share (headers / data credits)
   * - 1
     - 48 / 752 (the ceiling)
   * - 2
     - 28 / 359
   * - 3
     - 19 / 250
   * - 4
     - 14 / 197

Top-ups are decided once every 16 cycles and add at most 16 headers and
128 data credits to a class at a time. The part that raises what a class holds, outstanding and stored
together, back to its minimum is granted without drawing on shared room.
The part above that comes from the free part of the reservation,
which is split evenly among the classes that want more (their count rounded
up to 1, 2, 4 or 8). A class takes the largest of its whole gap, a half, a
quarter, an eighth or a sixteenth of it that fits its share, with headers
and data scaled together. The header part is rounded up, so data credits
come without a header only when the class already holds its header target,
or when no part fits with its header (for example because every descriptor
is taken). In the second case the data added stays within what the
outstanding headers of the class can carry, at 32 data credits a header for
P and Cpl and two for NP. No top-up is applied in a round in which a VC is
enabled. Advertised credit is never taken back, so a class that goes idle
keeps what it was given until the partner uses it. The other classes of the
port can meanwhile grow only into what remains of the reservation. Because
a class is not topped up above its targets while other P or Cpl classes are
active, what it keeps leaves them room. The minimums of both VCs are always
kept in the reservation, even while VC1 is disabled. For example, with VC1
disabled and VC0 P left at its ceiling, one half cell remains above the
minimums of the other classes, and they run on their minimums.

Because stored TLPs count toward the minimum, a class can have no
outstanding header credit while it holds stored TLPs and the free part of
the reservation is too small for a top-up. This happens when the port's
stored TLPs wait at their egress ports and another class still holds
credits that the partner has not used. For example, VC0 P has 30 headers
and 447 data credits outstanding while 20 writes of 256 bytes wait in the
buffer for P credits at their egress port, with an AtomicOp stored behind
them. That is 897 half cells, and with the minimums of the other five
classes (115) it takes all 1,012 half cells of the reservation. A read
that the partner sends after the AtomicOp then waits for an NP header.
Such a class is topped up again only when room comes back, which happens
when a stored TLP of the port leaves the buffer or when the partner uses
the credits of another class. At the latest, the class gets its minimum
back once its own stored TLPs have left. You must therefore expect an NP
request to wait at the partner for as long as the TLPs stored ahead of it
wait at their egress ports.

The NP headers outstanding on both VCs, together with the NPs received but
not yet routed and the NPs answered with a synthesized UR completion that
has not yet been sent, never exceed eight per port. NP header top-ups are
limited to the room this leaves, split between the two VCs while VC1 is on.
While VC1 is disabled, VC0 NP can hold all eight headers. Once VC1 Enable
is set, the part of a VC0 top-up above the minimum leaves one header of that
room for VC1, and with VC1 on the NP class of either VC holds at most seven
headers. Either VC can always get back to its minimum once its own NPs have
left.

When you enable VC1, every class of VC1 steps to its minimum within 32
cycles of VC1 Enable being set if one of the eight NP headers is free then.
VC0 NP gets no top-up from VC1 Enable being set until VC1 has stepped. If
VC0 holds all eight, outstanding or answered with UR completions still to
be sent, VC1 stays at zero until one of them is free. VC1 then steps
within 48 cycles of the first beat with which the next VC0 NP that the
switch forwards enters the port, or within 32 cycles of the injection of a
UR completion. You must therefore not make VC0 traffic wait for VC1's flow
control initialization. An NP that the switch answers with UR keeps its header
credit until that completion has been injected.

While VC1 is not enabled on a port its limits read zero. Credits are
returned to the class they were taken from. After the switch has drained,
the outstanding credits of every class of every enabled VC lie between its
minimum and its ceiling.

A TLP is charged when its first beat arrives, by its header: one header
credit and ``ceil(L / 4)`` data credits, where L is the Length field. A TLP
with a length fault is charged by its Length field whatever number of beats
arrived, and those credits are returned like any other's. A TLP on a TC
that the port maps to its disabled VC1 is charged to VC0 of its class, and
its credits are returned there. A TLP with one TLP prefix (Fmt 100) is
charged to the class of the header behind the prefix, and its credits are
returned to that class. A TLP with a reserved Fmt and Type, which includes
every TLP with Fmt 101, 110 or 111, or with two or more prefixes, has no
class. It is charged nothing and no
credit is returned for it. The switch logs it as a fatal error and contains
the port (see `Containment`_). Both credit directions of the port restart
only with the link, so you must take the link down and up again before you
release the port, or the partner stays short of the credits it counted for
that TLP.

Transmit interface
------------------

The transmit interface is a valid and ready handshake per port. A beat is
transferred in a cycle in which ``o_tx_valid`` and ``i_tx_ready`` are both
high. The switch follows these rules:

* Once ``o_tx_valid`` is high, the beat and its flags stay unchanged until
  the beat is transferred.
* ``o_tx_sop`` marks the first beat and ``o_tx_eop`` the last. The beats of
  one TLP are never interleaved with another TLP's beats.
* ``o_tx_valid`` may be low between beats of one TLP, because the switch
  forwards by cut-through and cells can arrive late.
* ``o_tx_dw_cnt`` follows the rule in `Beat layout`_.
* ``o_tx_nullify`` is asserted only with ``o_tx_eop``. A nullified TLP
  must be discarded by the DLL.

``i_tx_ready`` may take any value in any cycle and need not wait for
``o_tx_valid``.

The switch starts a TLP only when the partner's credits of its egress VC and
class cover the whole TLP, by the same rule that the partner applies to the
switch's advertisement. A class whose infinite flag is set is not checked
for that kind of credit, and its limit input is ignored. The switch's
consumed counters start at zero at every restart. The partner must follow
these rules:

* Present the limits of the new link from the cycle in which ``i_link_up``
  rises. The switch ignores the limits while ``i_link_up`` is low.
* Between restarts, only raise the limits, and never more than
  2\ :sup:`W-1` ahead of what the switch has consumed.
* Keep the infinite flags constant while the link is up.

The egress VC is given by the TLP's TC through the egress port's TC-to-VC
map.

PCIe restarts the flow control of a VC when the VC is enabled. The switch
restarts the advertisement of VC1 when VC1 is enabled, and its consumed
counters for the partner's VC1 credits restart at the same time. While VC1
is disabled the switch sends nothing on VC1 and ignores the VC1 limits.
The partner must present the limits of the new VC1 from the cycle in which
VC1 Enable is set.

Between the two VCs of a port a weighted round robin with the port's VC
weights chooses. While both VCs have a TLP ready to start, VC0 sends VC0
Weight + 1 TLPs for every VC1 Weight + 1 TLPs of VC1 (VC Weight register of
the vendor-specific capability, Registers document). The weights count
TLPs, not bytes, so the byte share follows them only when the TLPs of the
two VCs are of one size. A VC with no TLP ready takes no share, and the
other VC then has the whole link. The rule holds from one round to the
next, so a share measured over a window differs from it by at most one
round. Note that an NP or Cpl that arrived right behind a queued P of its
VC starts a cycle after the TLP before it in its class, and if the other VC
has a TLP ready in that cycle the round ends early.

The weighted share is promised only while both VCs have a TLP staged at the
egress port. Tx lends its egress credit to the two VCs by the same weights
(Architecture, Egress credit), so a VC with traffic waiting at the ingress
ports normally keeps a TLP staged for its turns. A VC can still run out of
staged TLPs, for example when its TLPs wait in the fabric, and its rounds
then end early. The share over a window is left open in that case.

Among the ingress ports that feed one egress port each stage of the fabric
arbitrates round robin. No order between TLPs of different ingress ports is
promised.

The following table gives the VC0 share of the egress bytes that the tx
bench measures over 8,000 cycles of a saturated link with 256-byte writes
on both VCs (``make test``, tests ``tx_vc_weights_*``). The bench accepts a
share within 2 points of the weighted share.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Weight fields (VC0, VC1)
     - Weighted share
     - Measured share
     - Link use
   * - 2, 0
     - 75.0%
     - 75.0%
     - 100%
   * - 0, 0
     - 50.0%
     - 50.0%
     - 100%
   * - 0, 15, VC1 idle
     - 100%
     - 100%
     - 100%

The bench also feeds each VC from a single leaf, which asks again 8 cycles
after each grant, with 12 cycles from a grant to staging and the link
ready in 82% of cycles. Each leaf asks for two writes at a time where a
second one waits, or only the leaf of one VC does and the other asks for
one. The VCs must together use at least 98% of the ready cycles. The
following table gives the results (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 34 12 14 12 14 14

   * - Test
     - Weight fields (VC0, VC1)
     - Two-write asks
     - Weighted share
     - Measured share
     - Link use
   * - ``tx_vc_weights_3to1_leaf``
     - 2, 0
     - both VCs
     - 75.0%
     - 74.9%
     - 99.9%
   * - ``tx_vc_weights_2to1_leaf``
     - 3, 1
     - both VCs
     - 66.7%
     - 66.8%
     - 100%
   * - ``tx_vc_weights_3to1_mixed``
     - 2, 0
     - VC1
     - 75.0%
     - 75.0%
     - 99.9%
   * - ``tx_vc_weights_3to1_mixed_vc0``
     - 2, 0
     - VC0
     - 75.0%
     - 74.9%
     - 100%
   * - ``tx_vc_weights_2to1_mixed_vc0``
     - 3, 1
     - VC0
     - 66.7%
     - 66.7%
     - 100%
   * - ``tx_vc_weights_8to1_mixed``
     - 7, 0
     - VC1
     - 88.9%
     - 81.6%
     - 98.3%
   * - ``tx_vc_weights_3to1_long_loop``, 20 cycles to staging, asks 12
       cycles after each grant
     - 2, 0
     - both VCs
     - 75.0%
     - 75.1%
     - 92.7%
   * - ``tx_vc_weights_light_leaf``, VC0 offered one write every 30
       cycles
     - 2, 0
     - both VCs
     - not applied
     - 37.2%
     - 99.9%

Two of these tests fail and are known issues. In ``tx_vc_weights_8to1_mixed``
the leaf of VC0 gets one write for each round trip of its ask, which is
less than its weighted share of the link, so VC0 cannot reach that share
whatever tx lends. In
``tx_vc_weights_3to1_long_loop`` the 40 cells that the P classes can hold
do not cover the longer loop with two-write asks, and the link idles while
the granted TLPs are still in the fabric.

The next table gives the VC0 share of the egress bytes at one egress port
of the switch at two ports per leaf, over 4,000 cycles, with 256-byte
writes kept waiting for VC0 at two ingress ports and for VC1 at two others
(``make test``, test ``top_vc_weights``). The test accepts a share within 5
points of the weighted share.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Weight fields (VC0, VC1)
     - Weighted share
     - Measured share
     - Link use
   * - 2, 0
     - 75.0%
     - 75.0%
     - 99.6%
   * - 1, 1
     - 50.0%
     - 50.0%
     - 99.9%
   * - 0, 2, VC1 idle
     - 100%
     - 100%
     - 99.9%

Ordering
--------

Within one ingress port, egress port and traffic class, TLPs leave in an
order that the ordering table permits, as the Transaction ordering document
applies it. Posted requests and completions never wait for a non-posted
request, so they keep moving while non-posted requests are stalled on
credits. RO is honored only when Enable Relaxed Ordering (Device Control
bit 4) is set on the ingress port. IDO is honored only between posted
requests, and only when IDO Request Enable (Device Control 2 bit 8) is set
on the ingress port. Otherwise the TLP is ordered as if the attribute were
clear, and it is still forwarded with its attributes unchanged. TLPs of
different ingress ports, or of one ingress port to different egress ports,
have no order between them.

Inside the switch, posted traffic never waits for stalled non-posted
requests. A TLP is considered for sending only once fewer than eight older
TLPs of its ingress port, ingress VC and class are queued, so it can wait
behind older TLPs to a congested egress port. The testbench counts it as a
violation when a posted TLP has not left after 2,000 cycles in which its
egress port has the partner credits for it and sends nothing. Those cycles
are counted only while no older P of the TLP's ingress port, egress port
and egress VC is still in the switch, and fewer than eight older TLPs of
its ingress port, ingress VC and class are. A broadcast counts as an older
P of every egress port and VC until its last copy has left.

Completions that the switch generates for configuration requests follow
the ordering table like any completions. Those with different tags may
leave port 0 in any order, and a UR completion for a later request can
leave before the completion of an earlier one. Completions with one tag
keep their order.

Nullified TLPs
--------------

A nullified TLP consumes no credits on either side. The switch counts the
credits of a TLP when it starts sending it, and it gives them back on the
end beat if that beat carries ``o_tx_nullify``. The partner's DLL discards
the TLP and never returns credits for it. You can therefore check the
credit exchange exactly, with nullified TLPs taking no part in it.

The switch sends a TLP nullified in two cases:

* Its ingress found a length fault at its end beat (see `Errors`_).
* Its ingress closed it early because of containment or a link-down (see
  `Containment`_ and `Link down and link up`_).

In both cases it is free whether the TLP leaves nullified or is not sent at
all, because that depends on how far it had travelled.

Routing
-------

TLPs are routed as a PCI-to-PCI bridge hierarchy routes them, by the
Type 1 headers of the port functions. A TLP is routed by the values in
force when its header is looked up, two cycles after its first beat is
received, and it keeps that egress afterwards. This holds for the windows,
the bus numbers, the Command register enables, the redirect and source
validation bits alike. A TLP whose header is looked up within 4 cycles of a
change of its egress port's ``i_link_up`` may be routed by either link
state.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - TLP
     - Egress
   * - Memory request from port 0
     - The downstream port whose 32-bit memory window or 64-bit prefetchable
       window holds the address. If none does, the request is unsupported.
   * - Memory request from downstream port q
     - Another downstream port whose window holds the address, or port 0
       when the address is outside the windows of port 0. An address in
       q's own windows, even where a lower-numbered port's window also
       holds it, or in port 0's windows but in no downstream port's, is
       unsupported, and so is a locked read. With P2P request redirect
       set on q, a request that would go to another downstream port goes to
       port 0.
   * - Completion, or ID-routed request or message
     - The downstream port whose secondary to subordinate bus range holds the
       target bus. From a downstream port, a bus outside port 0's range goes
       to port 0, while a bus in the ingress port's own range, or in port
       0's range but no downstream port's, has no route. The downstream
       ranges are checked first, so a downstream port left at its reset
       range of 0 to 0 claims bus 0. You must give every downstream port a
       bus range inside port 0's before any requester is enabled. With P2P
       completion redirect set on the ingress port, a completion that would
       go to another downstream port goes to port 0.
   * - Configuration request received on port 0
     - Served by the switch or forwarded to a downstream port as the
       section "Reaching a function" of the Configuration registers
       document gives. A request forwarded to port p is converted to
       Type 0 when its bus is p's secondary bus, and it is unsupported if
       it then names a Device Number other than 0.
   * - Configuration request received on a downstream port
     - None. It is an unsupported request (error kind 1 at the receiving
       port) and is answered with a UR completion whose Completer ID is the
       receiving port's.
   * - Message routed to the root complex, from a downstream port
     - Port 0, unchanged. Such a message received on port 0 has no route.
   * - INTx message or PME_TO_Ack from a downstream port
     - None. The switch terminates it and reports the result upstream
       itself (`Messages terminated by the switch`_). Such a message
       received on port 0 has no route.
   * - Broadcast message (port 0 only)
     - A copy to every downstream port, on the VC that the port maps the
       TC to, or on VC0 while the port's VC1 is disabled. A broadcast
       received on a downstream port is malformed.
   * - Other locally routed message
     - Terminated at the ingress port.

An unsupported non-posted request is answered with a UR completion
(`Switch-generated TLPs`_). A posted request with no route is dropped and
logged, and a completion with no route is dropped. I/O requests are
unsupported, since no port has an I/O window. With source validation
enabled on a downstream port, a request or message whose requester bus is
outside that port's secondary to subordinate range is unsupported.

A TLP whose egress port is contained or has its link down has no route.
Neither has a TLP whose TC the egress port maps to VC1 while that port's
VC1 is disabled. Otherwise the TLP leaves on the VC that the egress port's
TC-to-VC map gives its TC.

The 32-bit memory window is compared with address bits 31:20 and
requires bits 63:32 to be zero, so a request with a 4-DW header whose upper
address bits are not all zero never matches a 32-bit window. The
prefetchable window is compared with all 64 bits. Windows decode whatever
the Command register holds. When the windows of downstream ports other than
the ingress port overlap, the lowest-numbered of them claims the address.

Each port function applies its Command register as a PCI-to-PCI bridge
does. Memory Space Enable lets memory requests cross the bridge from its
primary side to its secondary side, and Bus Master Enable lets them cross
from the secondary side to the primary side. For port 0 the primary side is
its link, and for a downstream port it is the switch's internal bus. A
memory request or AtomicOp therefore needs these enables set:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Enables that must be set
   * - Port 0 to downstream port r
     - Memory Space Enable of port 0 and of r
   * - Downstream port q to port 0, including P2P request redirect
     - Bus Master Enable of q and of port 0
   * - Downstream port q to downstream port r
     - Bus Master Enable of q and Memory Space Enable of r

A request that is refused by an enable has no route. It is answered with
UR if it is non-posted, and dropped and logged (error kind 2) if it is
posted, both at the port that received it. An enable that is clear does not
change where a request goes. For example, a request from a downstream port
for an address in port 0's windows but in no downstream port's stays
unsupported when port 0's Memory Space Enable is clear. Messages, including
messages routed by address, completions and configuration requests are
never gated by the Command register.

TLPs are forwarded with their headers and payload unchanged, except for the
Type 1 to Type 0 conversion. Reads of up to 4 KiB are forwarded unsplit.

Configuration access
--------------------

Every port function has a Type 1 header, a PCI Express capability, a Virtual
Channel capability and the vendor-specific extended capability of the
Configuration registers document. You reach them with configuration
requests on port 0 only. A configuration write is a
non-posted request and takes effect when the switch executes it, which is
before its completion leaves port 0. A request that arrives after that
completion has left port 0 is routed by the new value.

Switch-generated TLPs
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 30 18 30

   * - TLP
     - Cause
     - Leaves
     - Fields
   * - Configuration completion
     - Configuration request served by the switch
     - Port 0
     - Status SC, with one DW of data for a read. A request to no function
       gets status UR.
   * - UR completion
     - Unsupported non-posted request, or a non-posted request for a down or
       contained port
     - Toward the requester, out of the port that received the request
     - Status UR, no data.
   * - MSI write
     - A rise of the interrupt condition (Configuration registers
       document, section MSI)
     - Port 0
     - One DW memory write to the MSI address with the MSI data.
   * - Assert_INTx or Deassert_INTx
     - A change of a collapsed INTx line
     - Port 0
     - Local routing, no data.
   * - PME_TO_Ack
     - The end of a gather
     - Port 0
     - Gather routing, no data.

The header fields of every generated TLP are given in the sections
"Completions from the switch", "MSI" and "Messages from the switch" of the
Configuration registers document, with the Completer ID of each case.
Generated TLPs use a reserve of buffer space outside the advertised credits,
so they never take credits from a link partner.

Messages terminated by the switch
---------------------------------

The switch is one PCI-to-PCI bridge hierarchy, so it answers for its
downstream ports toward the host. It terminates every INTx message and every
PME_TO_Ack received on a downstream port and sends its own on port 0 as
below. Neither sets an error status bit or is counted.

INTx collapse
~~~~~~~~~~~~~

The switch keeps, for every downstream port, the state of its four virtual
wires (INTA to INTD), set by Assert_INTx and cleared by Deassert_INTx.
Downstream port p is device ``p - 1`` on port 0's secondary bus, so its wire
w drives upstream line ``(w + p - 1) mod 4``, as a bridge maps the interrupt
pins of the devices below it. An upstream line is asserted while any wire
that maps to it is asserted. The switch sends an Assert_INTx or
Deassert_INTx on port 0 each time the state of an upstream line differs from
the state it last sent for that line. So two ports that assert the same
upstream line give one Assert, and the Deassert leaves when the last of them
deasserts. A repeated Assert for a wire that is already asserted sends
nothing. The messages that the switch sends have no order against the TLPs
that a downstream port sent before its INTx message, so a driver must read
its device to flush earlier writes.

A port whose link goes down or that is contained has all its wires
deasserted, and they stay deasserted while the link is down or the port is
contained, because the port's link input is discarded then. After the
release the port's wires follow the INTx messages that it sends.
While port 0's link is down the switch sends nothing and forgets what it had
sent, so after the link comes up it sends an Assert for every upstream line
that is then asserted. A line that changes and changes back before its
message is built may send no message at all.

PME_TO_Ack gather
~~~~~~~~~~~~~~~~~

The first PME_TO_Ack from a downstream port opens a gather. The ports that
count are the downstream ports whose link is up when the gather opens, at
most 16 cycles after the first beat of that PME_TO_Ack. A port stops
counting when its link goes down while the gather is open. A port whose link
comes up while the gather is open does not count. Once every port that
counts has sent a PME_TO_Ack since the gather opened, the switch sends one
PME_TO_Ack on port 0 and closes the gather. A PME_TO_Ack that a port repeats
while the gather is open is ignored. One that arrives after the last one due
but before the switch's own has left port 0 is either ignored or opens the
next gather.

Errors
------

The switch drops a malformed TLP and logs its header. These faults make a
TLP malformed:

* A reserved Fmt and Type combination, a format that the type does not
  allow (for example a 4-DW header on an I/O, configuration or completion
  TLP, or a message with a 3-DW header), or a TLP prefix.
* A payload above the ingress port's Max Payload Size.
* A beat count or end-beat DW count that disagrees with Length and TD.
* A memory request or AtomicOp that crosses a 4 KiB boundary.
* Byte enables that break the base specification's rules: a nonzero Last
  DW BE on a one-DW request, a zero First or Last DW BE on a longer one,
  non-contiguous byte enables on a request of three DW or more, or an I/O
  or configuration request longer than one DW. Reads with TH set are not
  checked. An AtomicOp has no byte enables (the First and Last DW BE fields
  are reserved for it), so those fields of an AtomicOp are not checked.
* An AtomicOp operand size other than one or two DW (FetchAdd, Swap) or
  two, four or eight DW (CAS).
* A message whose routing does not suit its code (for example an INTx
  message that is not routed locally, or an error message that is not
  routed to the root complex), or a broadcast message received on a
  downstream port.
* A TC that the receiving port maps to VC1 while its VC1 is disabled. You
  can set a TC's bit in VC1's TC/VC Map with VC1 Enable clear, as PCIe
  allows, and the TC then belongs to no enabled VC of that port.

A TLP that has no credit class (section `Credit advertisement`_) is logged
as its own event (kind 8) rather than as a plain malformed TLP. A downstream
port that receives one is contained, and port 0 only logs it.

Most faults are found on the first beat and the TLP is never forwarded. A
length fault shows only at the end beat, and the TLP then either leaves
nullified or is dropped, which is free.

A poisoned TLP (EP set) is forwarded unchanged and counted. A TLP whose
payload exceeds the egress port's Max Payload Size is dropped at the egress
and logged. The error events, their status bits, the header log and the
counters are given in the section "Error events" of the Configuration
registers document. For an event of the receive side, the status bit, the
header log and the counters are updated within 64 cycles of the TLP's last
beat.

Containment
-----------

Only downstream ports can be contained. A port is contained when software
asks for it, when an error event whose containment trigger is enabled
occurs at it, and when it receives a TLP that has no credit class.
Containment by an event takes effect within 64 cycles after the event's
status bit is set. The Contain and Contained bits and the release are given
in the section "Containment" of the Configuration registers document. While
a port is contained:

* Its link input is discarded, and the credits of what is discarded are
  still returned.
* A TLP it was receiving when containment began is closed at once and
  leaves nullified or is not sent.
* TLPs it received before containment that are still in the switch are
  delivered or dropped, which is free.
* TLPs for it are handled as follows: P dropped, NP answered with a UR
  completion to the requester, Cpl dropped. The UR completion is not sent
  when the requester's link has gone down since the request arrived (see
  `Link down and link up`_).
* Its configuration space stays reachable.

After the release the port takes TLPs from its link again, starting with
the next TLP that begins after the release.

Link down and link up
---------------------

A port whose ``i_link_up`` is low is handled as a contained port. Its
input is discarded and TLPs for it are handled as listed in `Containment`_.

A link-down restarts both credit directions of the port. The switch's
consumed counters for the partner's credits go to zero, and the
advertisement restarts from its minimum at the next link-up. TLPs
that the port received before the link went down may still be held in the
switch, and they are delivered or dropped, which is free.

At a link-down the limits drop to zero, and they stay at zero while the
link is down. After the link-up the switch holds them at zero until the
port's free cells and descriptors, counting those still held, can back the
minimum advertisement and the NP rule above leaves room for one NP header
per enabled VC. Then the limits step to the minimum in one cycle and grow
from there. VC1 steps with VC0, or later when it is enabled,
and its limits drop to zero when it is disabled.

UR completions for NPs that a port received before its link went down are
not sent on the new link, however short the link-down was. This holds for
every UR completion that the switch makes: those of the receiving port for
requests without a route (kinds 1 and 5), those of an egress port that
is contained or has its link down (kind 6), in either order of the two
ports' link-downs, and those for configuration requests on port 0 to no
function. Those of the receiving port still
queued for injection when ``i_link_up`` falls, those queued while it is low,
and those queued after the link-up for NPs that arrived before the
link-down are dropped, one a cycle, and each returns its NP header to the UR
limit as it goes. A completion that the switch is already offering for
injection when the link goes down is injected first, and the ones behind it
wait for that. It is dropped at the port's transmit side, as is every UR
completion of the old link that was injected earlier, at this port or at
the egress port of the request, whether it is staged for the port or still
on its way there. Such a drop is not an error and is
not logged. Held UR completions therefore delay the step after a link-up by
at most eight cycles beyond that injection, and not at all once the link
has been down for eight cycles after it. The injection of such a completion
waits only for the port's own injection reserve of two TLPs, which frees
once the injected TLPs already queued for the port have left the packet
buffer, and the old completions staged for the port are dropped from the
link-up on to make room for them.

A configuration completion with status SC is not covered by this rule. If
port 0's link goes down after the first beat of its request, the completion
may be sent on the new link or dropped.

The switch tells the completions of the old link apart by a count of the
port's link-downs, three bits wide, that is taken as the first beat of the
request arrives. The request carries it to its egress port, and each UR
completion carries it inside the switch, including one that a contained or
down egress port gives for a request that waited there. A completion is
therefore taken as one of the new link and sent if the link of its
requester port went down 8, 16 or any other multiple of eight times
between the first beat of the request and the staging of the completion at
that port.

If a port's link goes down while it is receiving a TLP, the TLP is closed at
once and leaves nullified or is not sent. If a port's link goes down while
it is sending a TLP, ``o_tx_valid`` goes low from the cycle after
``i_link_up`` falls, and the rest of that TLP is discarded inside the
switch. TLPs queued for the port are then handled as for a contained port.
The DLL must discard a TLP that was left open when its link went down.
While the link is down the switch offers no beat and ignores
``i_tx_ready``.

A link-down at port 0 is handled in the same way, and it does not reset the
switch.

Reset
-----

``i_rst_n`` is sampled on the rising edge of ``i_clk``. Hold it low for at
least one cycle. Reset clears all state of the switch: every stored TLP is
lost, every queue and table is emptied, every configuration register takes
its reset value and both credit directions restart.

While ``i_rst_n`` is low, no port takes a transfer. Receive beats are
discarded and ``o_tx_valid`` is low on every port. The limits show the
minimum advertisement of VC0 during reset, with VC1 at zero, whatever the
state of ``i_link_up``, and grow from there after reset. In
the first cycle after reset ends, every interface accepts a transfer. A
receive beat sent against the minimum advertisement is taken, and a
configuration request on port 0 is served.

Where requests meet
-------------------

The table gives the outcome wherever two actions meet on one address,
resource or TLP. Where it says that the order is free, the reference model
must accept either outcome.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A window or bus number is rewritten while requests that it covers are
       in the switch
     - Each TLP is routed by the values in force when its header is looked
       up. TLPs already routed keep their egress.
   * - A configuration write changes a value that routes requests arriving
       at any port, a Command register enable included
     - The write takes effect when the switch executes it, which is after
       its first beat is received on port 0 and before the first beat of its
       completion leaves port 0. A request whose first beat is received
       before the write's first beat is routed by the old value. A request
       whose first beat is received after the completion's first beat has
       left port 0 is routed by the new value. A request received in between
       may be routed by either value, and the order is free.
   * - A TC-to-VC map is changed while TLPs of the moved TCs are in the switch
     - Each TLP keeps the ingress VC it took when its header was decoded and
       the egress VC it took when it was routed. TLPs of one TC before and
       after the change may leave in either order. You must change a port's
       map only while neither side holds credits consumed by the moved TCs,
       as the partner's credit accounting must agree with the switch's.
   * - Containment begins while the contained port has reads outstanding
     - Completions that return to the contained port are dropped. Reads from
       the contained port still in the switch are delivered or dropped, which
       is free. Reads that had already left toward the port's link get
       no completion through the switch.
   * - Containment begins, or a link goes down, in the middle of a received
       TLP
     - The TLP is closed at once. It leaves nullified or is not sent.
   * - A link goes down in the middle of a transmitted TLP
     - The rest of the TLP is not offered and the DLL discards the open
       TLP. If it was a non-posted request it gets no completion.
   * - A nullified TLP
     - It consumes no credits at either side.
   * - A TLP with a length fault is already being forwarded by cut-through
     - It leaves nullified or is dropped, which is free.
   * - A broadcast meets a down or contained downstream port
     - That port's copy is dropped. The other copies are sent. A copy for
       a port whose link or containment changes while the broadcast is in
       the switch is sent or dropped, which is free.
   * - Two downstream ports assert INTx wires that map to one upstream
       line, in any order
     - One Assert_INTx leaves port 0, and one Deassert_INTx once both
       wires are deasserted.
   * - A port's link goes down, or the port is contained, while its INTx
       wires are asserted
     - Its wires are deasserted, and a Deassert_INTx leaves port 0 for
       every upstream line that no other port holds.
   * - A port's link goes down while a gather is open
     - The port no longer counts. If it was the last one due, the
       PME_TO_Ack leaves port 0.
   * - A PME_TO_Ack arrives after the last one due of a gather, before the
       switch's own PME_TO_Ack has left port 0
     - It is ignored or opens the next gather, which is free.
   * - A port's link comes up or goes down within 16 cycles after the
       first beat of the PME_TO_Ack that opens a gather
     - The port may count or not, which is free.
   * - A Command register enable is cleared while requests that it gates
       are in the switch
     - Requests already looked up keep the egress they were given.
   * - Two ingress ports send to one egress port
     - Round robin. The order between them is free.

Performance
-----------

The testbench link model takes 26.25 bytes a cycle per port. The
utilization and latency targets are measured by the tests
``top_perf_uniform``, ``top_perf_perm`` and ``top_perf_latency`` of
``make test`` at full size. The uniform figure misses its target, and the
known-issues list gives its per-hop counters (``top_perf_uniform``). The
full-size figures below were measured before the read port let any later
queued packet pass a held head. At two ports per leaf that change moved
``top_perf_uniform`` from 66.8% to 66.6%.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Figure
     - Target
     - Measured
   * - Egress utilization, uniform random destinations, 256-byte posted
       writes, unlimited partner credits, 20,000 cycles after warm-up
     - at least 92%
     - 61.4%, target missed (``make test``, ``top_perf_uniform``)
   * - Egress utilization, every port sending to the same index on the next
       leaf, 20,000 cycles after warm-up
     - at least 85%
     - 85.9% (``make test``, ``top_perf_perm``)
   * - Zero-load cut-through latency across leaves, first header beat in to
       first beat out
     - at most 36 cycles
     - 30 cycles (``make test``, ``top_perf_latency``)
   * - Total storage, SRAM macros and flop arrays over 64 bits, reported by
       ``make synth``
     - at most 5 Mbit (5,242,880 bits)
     - not yet counted from every unit's netlist; the units counted so far
       put the tx per-TLP arrays, the ordering queues, the error logs and
       configuration arrays and the other leaf and spine arrays over their
       lines (``make synth``)

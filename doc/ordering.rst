Transaction ordering
====================

The switch keeps PCIe transaction ordering per stream. A stream is the
traffic from one ingress port to one egress port in one egress VC, which is
at least as strict as ordering per traffic class. Three units apply the
rules: ``bpsw_ordq`` among the TLPs still queued at ingress, ``bpsw_plsel``
for the paths that dispatched TLPs take through the planes, and ``bpsw_tx``
among the TLPs in egress staging. The normative rule set is the ordering
table in PCIe transaction ordering article, section 3. Where the table lets
a later TLP pass but does not require it, the switch is free to keep the
order, and this document says where it uses the permission.

Sequence numbers never decide a pass, because they wrap while an entry
waits without limit. Every pass between queues is decided by counts of the
P ahead.

Ordering table
--------------

Later TLPs are rows and earlier TLPs columns, as in the article. "NP" is a
read (B) or a non-posted request with data (C).

.. list-table::
   :header-rows: 1
   :widths: 8 22 14 56

   * - Entry
     - Later TLP
     - Earlier TLP
     - As applied by the switch
   * - A2a
     - P
     - P
     - Never passes. Kept by the ordq P queue, the bound plane and the tx P
       queue.
   * - A2b
     - P with RO, or P with IDO and another requester ID
     - P
     - Used. A P with RO passes any earlier P. A P with IDO passes an
       earlier P whose flow index differs.
   * - A3
     - P
     - Read
     - Must be able to pass. A P never waits for an NP anywhere.
   * - A4
     - P
     - NP with data
     - As A3.
   * - A5a
     - P
     - Cpl
     - Used. A P never waits for a Cpl.
   * - A5b
     - P
     - Cpl
     - Applies to PCIe-to-PCI bridges only. The switch behaves as in A5a.
   * - B2a
     - Read
     - P
     - Never passes.
   * - B2b
     - Read with IDO and another requester ID
     - P
     - Not used. The read is ordered as if IDO were clear.
   * - B3
     - Read
     - Read
     - Used. No order is kept between NP.
   * - B4
     - Read
     - NP with data
     - As B3.
   * - B5
     - Read
     - Cpl
     - Used. No order is kept between NP and Cpl.
   * - C2a
     - NP with data
     - P
     - Never passes unless C2b applies.
   * - C2b
     - NP with data and RO, or with IDO and another requester ID
     - P
     - Used for RO. IDO is not used.
   * - C3
     - NP with data
     - Read
     - As B3.
   * - C4
     - NP with data
     - NP with data
     - As B3.
   * - C5
     - NP with data
     - Cpl
     - As B5.
   * - D2a
     - Cpl
     - P
     - Never passes unless D2b applies.
   * - D2b
     - I/O or configuration Cpl, Cpl with RO, Cpl with IDO and another ID
     - P
     - Used for RO only (see below).
   * - D3
     - Cpl
     - Read
     - Must be able to pass. A Cpl never waits for an NP anywhere.
   * - D4
     - Cpl
     - NP with data
     - As D3.
   * - D5a
     - Cpl of another transaction ID
     - Cpl
     - Used in ordq and on the planes. Tx keeps completions of one VC in
       arrival order.
   * - D5b
     - Cpl of the same transaction ID
     - Cpl
     - Never passes. Kept by the flow index in ordq, the pinned flow plane
       and the tx Cpl queue.

The I/O and configuration clause of D2b is not used. A completion for an
I/O or configuration read cannot be told from a memory read completion by
its header, and the switch routes no I/O requests, so D2b here means a
completion with RO honored. Completions that the switch generates are
ordered like any other completion.

IDO is used only between posted requests. A read, an NP with data or a
completion with IDO set is ordered as if IDO were clear, because passing
only the P of other requesters would need per-requester counts of the P
ahead.

Enables and descriptor flags
----------------------------

Rx computes the flags below from the header and the ingress port's
configuration and writes them into the descriptor. The ingress port's
Device Control bit 4 (Enable Relaxed Ordering, ``ro_en``) gates RO, and its
Device Control 2 bit 8 (IDO Request Enable, ``ido_req_en``) gates IDO. A
TLP whose bit is not enabled is ordered as if the attribute were clear.
Device Control 2 bit 9 (IDO Completion Enable, ``ido_cpl_en``) has no
effect on ordering, because completions never use IDO. Attributes are
forwarded unchanged, and TLPs that the switch generates carry neither
attribute and have every flag clear.

.. list-table::
   :header-rows: 1
   :widths: 12 30 28 30

   * - Flag
     - P
     - NP
     - Cpl
   * - ``ro``
     - Attr[1] and ``ro_en``
     - Attr[1] and ``ro_en``
     - Attr[1] and ``ro_en``
   * - ``ido``
     - Attr[2] and ``ido_req_en``
     - 0
     - 0
   * - ``pass_p``
     - 0
     - ``ro`` for a request with data (I/O write, configuration write,
       AtomicOp), otherwise 0
     - ``ro``
   * - ``flow_idx``
     - ``flow_hash`` of the stream and the requester ID, tag 0
     - 0 (unused)
     - ``flow_hash`` of the stream, the requester ID and tag bits [7:0]

Every P gets a flow index, because an IDO P compares it with the P ahead.
Two requesters or two transactions that share a flow index are treated as
one, which only adds order.

Ingress queues
--------------

Each ordq keeps P, NP and Cpl queues per ingress VC, each in arrival order.
TLPs of one traffic class share both the ingress VC and the egress VC, so
the rules below compare entries of one stream within one VC's queues.

When an NP or Cpl entry is enqueued it records ``p_all``, the number of
entries in its VC's P queue, and ``p_own``, the number of those in its own
stream. When a P entry leaves from position r of its P queue (r older P
entries are still queued), every NP and Cpl entry of the VC with
``p_all`` above r decrements ``p_all``, and also ``p_own`` if the P belongs
to its stream. A P at a position of ``p_all`` or more arrived after the
entry and changes nothing. An entry leaves when plsel takes it.

An entry may leave ahead of older entries of its stream as follows, and
entries of other streams never constrain it.

* A P may pass an older queued P of its stream only if it has ``ro``, or
  it has ``ido`` and the two flow indexes differ.
* An NP may leave when ``p_own`` is zero or it has ``pass_p``.
* A Cpl may leave when ``p_own`` is zero or it has ``pass_p``, and no
  older Cpl of its stream with the same flow index is queued.
* A P passes NP and Cpl, and NP and Cpl pass each other, without condition.

The scheduling window holds the oldest eight entries of each queue, so it
also holds every older entry of the same queue that a window entry must be
compared with.

Entries that never reach plsel are handled as follows. A discarded entry
(``DISP_DISCARD``) and a configuration request (``DISP_CFG``) belong to no
stream. They count in ``p_all`` while they are queued, never in
``p_own``, and constrain no other entry. A broadcast entry (``DISP_BCAST``)
is a P of every stream of the port. It counts in the ``p_own`` of every NP
and Cpl behind it, no P passes it, it passes no older P, and it leaves the
queue when plsel grants its last copy. Each copy is requested as a P
without RO or IDO of the stream to one egress port. The copies go out one
at a time, each to the lowest port still to serve whose internal VC has
room at the read port. A refused copy's port waits three cycles before it is
asked again, because plane selection refuses a P asked within
``CHAIN_CYCLES`` (3) cycles of a refusal of its stream and counts that
refusal as a new one. Every copy is handed to the read port with ``bcast`` set, and the
last one with ``bcast_last`` as well. The read port counts the copies still
outstanding and frees the units when that count reaches zero after the last
copy, because an earlier copy can still be refused and read again after a
later copy was granted. Only one broadcast is in progress at a time.

The ordq asks plsel for at most one entry a cycle and never for an entry
that is already asked. Among the eligible entries it asks for the oldest
one that has not been denied, and for the oldest denied one only when none
is left. In that case every denied mark is cleared, so a denied entry is
asked again after every other eligible entry has had its turn.

A P is also eligible while the older P of its stream that it may not pass
are all at plane selection (asked and not yet answered), so a stream of
single-cell writes can be asked for once a cycle. Plane selection keeps
such a chain in order by refusing every P that is asked within three cycles
after a refused P of its stream (see Plane selection). That needs the
requests of one stream to go out oldest first, so a P is not eligible while
a younger P of its stream is at plane selection. A refused P is then asked
again only after the answers for its younger P are back, which is more
than three cycles after the last of them was asked, and the refusals end.
Broadcast entries take no part in this and wait as described above.

The read port reports, per internal VC, how many more granted packets it
can take (``o_ivc_room``). An entry is eligible only while that room is
larger than the number of requests of its internal VC still in flight,
from the cycle after the ask to the cycle of the answer. Three requests
are in flight when one is asked every cycle, and the room is reported one
cycle late, so one internal VC can be asked for every cycle only when the
read port can hold PS_LAT + 2 granted packets per internal VC.
``RDP_WAIT_DEPTH`` is PS_LAT + 5, so one stream of single-cell writes is
asked for every cycle. The ordq testbench measures 1.000 requests a cycle
against its read-port model (``make test``, ``ordq_small_tlp_stream_p8``).

Plane selection
---------------

For every remote stream ``bpsw_plsel`` keeps the bound plane, the count
``bound`` of P in flight on the bound plane, and the in-flight counts
``off_ro`` and ``off_ido`` of RO and IDO P sent off the bound plane. For
every local stream it keeps the count of P granted whose start cells the
leaf has not yet taken. Each flow table entry holds a plane and an
in-flight count. A dispatch tags its start cell with what it was counted in
(``ack_tag_t``), and the ack undoes exactly that.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - TLP
     - Waits until
     - Takes
   * - P with RO
     - Never waits
     - Any plane, or the bound plane while another entry of its stream
       waits
   * - P without RO or IDO
     - ``off_ro`` and ``off_ido`` are zero
     - The bound plane
   * - P with IDO, without RO
     - ``off_ro`` is zero and, off the bound plane, its wait count is zero
       and no other entry of its stream waits
     - Its flow's plane while the flow count is above zero, otherwise any
       plane (the bound plane while another entry waits)
   * - NP or Cpl without ``pass_p``
     - Its wait count is zero and ``off_ro`` and ``off_ido`` are zero
     - An NP any plane, a Cpl its flow's plane while the flow count is
       above zero, otherwise any plane
   * - NP or Cpl with ``pass_p``
     - Never waits
     - As the row above

A P on the bound plane counts in ``bound``, an RO P off it in
``off_ro``, and an IDO P off it in ``off_ido``. An IDO P and every Cpl also
count in their flow entry. NP count nowhere and need no ack.

Each rule is safe for the following reasons.

* Cells of one plane and one internal VC stay in dispatch order from the
  read port to staging, and tx keeps the order from the start cell on, so a
  P that follows earlier P of its stream on one plane cannot pass them.
* A P with RO may pass every earlier P, so it needs no wait.
* Every earlier P of a stream that is still in flight is either on the
  bound plane ahead of a plain P or counted off the bound plane, so zero
  off-bound counts mean that no earlier P can be passed.
* The earlier P that an IDO P may not pass are those of its own requester.
  Its earlier IDO P share its flow entry and plane. Its earlier non-IDO P
  are on the bound plane, and its earlier RO P are on the bound plane or in
  ``off_ro``.
* NP and Cpl travel in other internal VCs and can overtake P inside one
  plane, so they need every earlier P acknowledged, on the bound plane and
  off it.
* Completions of one transaction ID share a flow entry, which keeps them on
  one plane and one internal VC while any of them is in flight.

An entry that has to wait takes one of the four wait slots of its ingress
port (``WAIT_SLOTS``). The slot holds the stream, the entry's descriptor
index and its wait count, which is loaded with ``bound`` when the entry
first waits. Acks on the bound plane count it down and leave it at zero.
Acks of one plane and one internal VC come back in dispatch order, so the
first ``bound`` acks belong to the P that were in flight when the entry
began to wait, and any later ack belongs to a younger P. An entry without a
slot has a wait count of ``bound``. A stream holds at most one slot. A
request of a stream whose slot belongs to another entry is treated as
above. When all four slots are taken, a request that would wait takes over
the slot of an entry whose count has reached zero, and that entry waits
again from its stream's count when it is next refused. Only when every slot
is still counting is a request that would wait refused without a slot and
asked again later, and those counts reach zero within the time their acks
take.

An entry whose wait count has reached zero holds off no other entry of its
stream, because it may still be refused for egress credit, for thousands of
cycles when its egress port holds the NP credits of its link partner at
zero. Another ordered entry of the stream then goes as soon as no P of the
stream is in flight.

The counts are three bits wide. Plsel grants a TLP that needs an ack only
while fewer than seven TLPs of its leaf to the same egress port await their
acks (``ACK_DEPTH``), so no stream count overflows. While any entry of a
stream waits, no new P of that stream leaves the bound plane, so the
off-bound counts only fall and no wait can starve. An IDO P whose flow is
pinned off the bound plane therefore waits until the other entry is
released or its flow count reaches zero.

Plsel refuses a P when a P of the same port and stream was refused, for any
reason, in one of the three cycles before (``CHAIN_CYCLES``). This is the
other half of the ordq rule that lets a P follow an older P that is still
at plane selection: if the older one is refused, the younger one must not
go. A P refused this way takes no wait slot, because the older P that it
followed may not have been sent and would then be missing from its wait
count. The P's own refusal does not count, because a P refused for egress
credit is asked again within three cycles when nothing else of its port is
eligible, and it would otherwise never pass.

The bound plane may change only in a cycle in which ``bound``, including
dispatches still in the pipeline, is zero, no entry of the stream waits,
and no TLP of the stream is chosen. Plsel
rebinds together with the choice of a P without RO or IDO that finds the
stream in that state, and the P takes the new plane. This is the same as
rebinding in the cycle before, because only the stream's own port chooses
for it and its earlier choices are forwarded. A stream that holds its plane
in the plane occupancy of the Architecture document (section "Plane
selection"), or whose plane nobody holds, keeps it. Another stream rebinds
to a free plane when there is one, and otherwise only to a plane whose
score is lower than that of the bound plane. After reset every stream of
local port i is bound to plane i modulo the number of planes.

A stream of P without RO or IDO that never runs dry would keep its plane
for good, even when another stream holds it. Plsel therefore refuses such a
P, without taking a wait slot, while the stream has P in flight, another
stream holds its bound plane and a plane is free for its destination leaf
and VC. Whether the other choosers of the cycle leave that plane to it is
not asked. The stream then drains and rebinds with a later P. The hold
ends once the stream is idle, so it cannot starve the P.

A flow may take a new plane only when its count, including dispatches still
in the pipeline, is zero.

The plsel pipeline reads the tables at choice and writes them a fixed
number of cycles later. It needs these bypasses and stalls.

* The stream counts read at choice are brought up to date in the decision
  cycle. The decision of the previous cycle of the same port is added, and
  the acks applied in the choice cycle are taken off, so the decision sees
  the exact counts. The flow count adds the dispatches still in the
  pipeline and takes the plane of the youngest pending dispatch of the
  entry. The wait slots are read in the decision cycle itself.
* A new wait count has the acks of the same cycle taken off, because the
  table applies them in that cycle too.
* Only one dispatch may touch a flow entry per cycle. A second requester of
  the entry waits a cycle and then sees the first through the bypass.
* The table write adds one to the counts it touches, and acks subtract one
  in the cycle they are applied. A value read at choice is never written
  back, because acks applied in between would be lost.
* Remote acks are applied at two a cycle and never wait, and each port's
  local ack is applied in the cycle after the leaf grants the start cell.
  Plsel queues the acks of each remote egress port in its own queue of
  ``ACK_DEPTH`` entries, so the in-flight limit above also bounds the
  queues. A queued ack only delays the waits that depend on it, because
  applying an ack never waits on anything. The write of a dispatch must land before its own ack
  can arrive, which holds because the write takes fewer cycles than the
  path from choice to the start cell in staging (at least 14 cycles by the
  latency budget). A count never underflows, and the RTL asserts this.

Plane choice
~~~~~~~~~~~~

Where a rule lets a TLP take any plane, plsel takes a plane of lowest score
for the internal VC and destination leaf. The score is one bit for no uplink
credit in that internal VC above a depth estimate, which counts the TLPs
with ``ack_req`` granted to that leaf on the plane and not yet acknowledged.
The credit is three cycles old at the decision, and a grant enters the
estimate that the fourth decision after it sees. The free planes of a
request are its planes of least score less those that grants to its leaf
took in the three decisions before. For a P without RO or IDO the planes
of least score are taken among the free planes when there are any. Every
remote request of the cycle chooses, except a P without RO or IDO that keeps
its bound plane by the rule above.
The choosers of one destination leaf and internal VC, taken in the rotating
port order, take the free planes in order from the lowest plane, one each.
A P without RO or IDO rebinds only to such a plane. Any other TLP that finds
none takes the first plane of least score, rotating from the local port
index. Two rebinds of one cycle to the same leaf and VC therefore never
share a plane, and a rebind never takes a plane granted to its leaf in the
three decisions before.

A request is denied, and may be asked again, when the waiting rule holds
it, when it is a P that the refusal chain holds, when another port of the
leaf asks for the same flow entry or, for a remote TLP that needs an ack,
the same egress port in the same cycle (the requester next in a rotating
order wins), when ``ACK_DEPTH`` TLPs to its egress port await their acks,
when its flow count is at its limit of 15, or when it is a local P and
seven P of its stream await the leaf (``LOC_DEPTH``). NP are never held
for credit here. The read port holds a packet without credit in its own
internal VC, so it holds no other traffic.

Local streams
~~~~~~~~~~~~~

A local egress port has one path, through the leaf switch, and a local
stream follows the waiting rule of a remote stream with one plane. The read
port keeps one open packet per internal VC, so a start cell that the leaf
refuses for lack of credit or a busy lane can be passed by start cells of
other internal VCs. A local P is therefore acknowledged when the leaf
grants its start cell (``o_loc_ack`` of the leaf, ``i_loc_ack`` of plsel),
because from that grant the cells of one leaf input reach staging in grant
order. An NP, or a Cpl without ``pass_p``, is granted only when every older
P start of its stream has been granted by the leaf. A P never waits for an
NP or Cpl, so a read that the leaf holds for lack of NP credit does not
hold the writes of its stream. Local streams use no flow table and no
off-bound counts, because one path in one internal VC keeps P and the
completions of one transaction in order.

Plsel sets ``ack_req`` on every local P, which is what the leaf acks. The
local tx sees the same flag and also sends an ack on the ack network.
Plsel keeps ack queues for remote egress ports only, so it drops that ack.

Egress
------

Tx links each start cell into the queue of its class and VC when it writes
the cell into staging, and sends the ack in that cycle. An NP or Cpl
records ``p_ahead``, the number of P in its VC's P queue that have not
started on the link. Within a VC the following apply.

* The P queue starts its head when the partner's P header and data credits
  cover it. A P never waits for an NP or Cpl.
* The NP queue starts its head when ``p_ahead`` is zero or it has
  ``pass_p``, and the partner's NP credits cover it. NP credits may stay at
  zero for any time.
* The Cpl queue starts its head when ``p_ahead`` is zero or it has
  ``pass_p``, and the partner's Cpl credits cover it.
* When a P starts, or is dropped (Max Payload Size check, contained port),
  every NP and Cpl of the VC with ``p_ahead`` above zero decrements it.

A P reaches staging past classes that stall at the link by the egress
credit rules (Architecture, Egress credit). Tx lends a P or Cpl class only
cells and TLPs that the partner's credit already covers, so every cell lent
to those classes can leave, and a completion staged behind a P of its VC
waits only for a P that can leave. Unspent balances that the leaves keep are
given back when another class waits for the credit. A P whose partner's
credit covers it therefore gets its egress credit, whatever its window and
whatever the other classes of the port do.

Up to two TLPs of one class can arrive at once, one per lane. Staging
keeps one cell per class that only the oldest incomplete TLP of that class
(in start-cell order) may use. Without it the younger TLP could take the
last free cells while the older one, which must leave first, can never
complete.

Models
------

``make model`` runs two Murphi models with rumur, two threads each, and a
set of deliberate faults on copies of them. A model must finish in five
minutes. Every fault must be reported with its expected error, which shows
that the checks can fail. The whole target takes about seven minutes.

The message model (``model/ordering_msg.m``) holds one stream from one
ingress port to one egress port through two planes. It has ordq with
``p_own`` counts and the position rule, the table checks between queued
entries, the stream table with snapshots and waits, rebinding, a flow
table of three entries in which the IDO flow of requester 1 and the
completion flow of transaction 0 share an entry, per-plane FIFOs per
internal VC, acks returned in order per plane and internal VC, and tx with
``p_ahead`` counts. Plane choice, ack timing, NP transmission and rebinding
are free, so every interleaving is explored. With ``LOCAL`` set it models a
local stream on one plane. The ack is sent when the leaf grants a start
cell, and the cell then reaches staging through one lane that all classes
share. It checks that every pair
delivered out of arrival order is permitted by the table (an error names
the entry), that nothing is lost or duplicated, that the counts equal the
TLPs in flight and return to zero, that some TLP can always move, and that
P and Cpl always have a move that needs no NP transmission, so posted
traffic and completions keep moving while NP are stalled on credits. An ack
or a cell that a state does not expect is an error.

The pipeline model (``model/plsel_pipe.m``) runs plsel cycle by cycle with
a two-cycle choice-to-write pipeline. Port 0 presents up to three TLPs (P,
P with RO, read, Cpl) and port 1 up to two Cpl, and all completions share
one flow entry. Each cycle zero to two acks arrive from any plane and
internal VC. It checks against the TLPs really in flight that a flow is
never dispatched on a second plane, that no count underflows, and that no
waiting TLP is released before the acks it depends on.

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 26 44 12 8 10

   * - Run
     - Size
     - States
     - Time (s)
     - Result
   * - ordering_msg
     - 4 TLPs of 5 kinds (P, RO P, IDO P of requester 1, read, Cpl of
       transaction 0), 2 planes
     - 1,581,209
     - 291
     - Time-out in ``make model``, pass alone (below)
   * - ordering_msg_all3
     - 3 TLPs of all 9 kinds (adds IDO P of requester 0, NP with data and
       RO, Cpl of transaction 1, Cpl with RO), 2 planes
     - 276,412
     - 70
     - Pass
   * - ordering_msg_one_plane
     - As ordering_msg_all3 on one plane
     - 81,809
     - 18
     - Pass
   * - ordering_msg_local
     - As ordering_msg_all3 on the local path, acks at the leaf's grant of
       the start cell, one lane from the leaf to staging
     - 199,476
     - 37
     - Pass
   * - plsel_pipe
     - 2 ports, 5 TLPs, 1 shared flow entry, 2 planes
     - 32,684
     - 136
     - Pass

The times were measured with two threads per model on a shared
eight-core machine with a load average between 30 and 50. Under that load
ordering_msg did not finish within its five minutes in ``make model``, which
counts as a failure. The same generated model, run alone under the same
load, explored all 1,581,209 states in 291 s and found no error. The pipeline model was also run once with
``PIPE`` set to 3 (74,628 states, 142 s, no error), which ``make model``
does not repeat.

What the models leave out:

* One stream and one VC, so ``p_all`` equals ``p_own`` and streams never
  meet. Other streams only pass freely.
* Single-cell TLPs, unbounded fabric and staging queues, and no credits.
  The staging reserve for the oldest incomplete TLP and the read port's
  credit behaviour are therefore not modeled.
* The read port of a remote stream is not modeled apart from the plane,
  because a FIFO per internal VC in front of a FIFO per internal VC keeps
  the same order.
* The scheduling window, sequence numbers and the four wait slots per
  port. The message model keeps per waiting entry a snapshot of the
  bound-plane dispatches and compares it with the acks, which is the same
  as the RTL's wait count.
* A P asked while an older P of its stream is still at plane selection,
  and the refusal chain that keeps such P in order. In the models a P
  leaves ordq only after the older P it may not pass have left. The ordq
  and plsel testbenches check the chain against the ordering table.
* P with both RO and IDO, IDO on NP and Cpl (not used), broadcast, discard,
  nullify, containment and egress credit.
* In the pipeline model, IDO P and the off-bound IDO count, and bypassing
  within a port (one head per port), so the rule that no P leaves the bound
  plane while an entry waits is checked only by the message model.

Counterexamples
~~~~~~~~~~~~~~~

Each fault below is a rule that the models rejected, with a trace that
rumur reported (the trace can differ from run to run, because the search is
threaded), the rule now stated above, and the directed test that must
reproduce the case at the top level. A fault run passes when rumur reports
its expected error. For the faults that let an NP or Cpl pass a P, the
expected text is the common part of the B2a, C2a and D2a messages, because
the threaded search can reach either first.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Fault run
     - Trace
     - Rule and test
   * - fault_local_no_wait
     - Local path on which a read does not wait for acks. A write and then
       a read are dispatched. The write's start cell is not yet granted by
       the leaf, the read's is, and the read is sent first (B2a).
     - A local NP or Cpl without ``pass_p`` waits for the leaf to grant the
       start cells of every older P of its stream.
       ``plsel_local_c1_p8``, ``ordq_local_path_p8`` and
       ``top_ord_local_read_after_write``: writes whose start cells are
       refused for a while, then a read to the same local port.
   * - fault_local_lane_by_class
     - Local path with acks at the leaf grant, but with cells reaching
       staging in order only per class. A write's start cell is granted and
       acked, the read is then dispatched and granted, and the read reaches
       staging first (B2a).
     - Cells of one leaf input reach staging in the order the leaf granted
       them. This is a rule of the leaf and tx, covered at the top level by
       ``top_ord_local_read_after_write``.
   * - fault_ahead_any_p
     - A write, a read and an RO write are queued. The RO write leaves
       first, as it may, and the read's count falls on that departure, so
       the read leaves while the first write is still queued (B2a). Another
       run found the same with an IDO write of another requester.
     - The position rule for ``p_all``.
       ``top_ord_read_after_waiting_write``: a write held in ordq, a read,
       then an IDO write of another requester and RO writes that leave
       first.
   * - fault_np_ignores_off_bound
     - An IDO write, then a read. The write goes off the bound plane, and
       the read is released on the bound-plane snapshot alone, takes the
       same plane in the NP internal VC and arrives first (B2a). Another
       run found the same with a completion (D2a).
     - NP and Cpl also wait for zero off-bound counts.
       ``top_ord_ro_burst_then_read``: RO writes onto a congested plane,
       then a non-RO write and a read.
   * - fault_ido_ignores_bound
     - P then IDO P of one requester. The IDO P goes off the bound plane
       at once and is delivered first (A2a).
     - An IDO P off the bound plane waits for its wait count.
       ``top_ord_ido_same_requester``: a write then an IDO write of the
       same requester while the bound plane is congested.
   * - fault_tx_p_behind_np
     - Tx holds P behind a head NP that may leave. With NP never sent, a P
       in staging can no longer move.
     - A P never waits for an NP. ``top_ord_np_credit_stall``: egress NP
       header credits at zero for thousands of cycles, posted bound checked.
   * - fault_duplicate_at_tx
     - A start cell is linked twice into a tx queue. The check that nothing
       is lost or duplicated fails at once.
     - Check of the model only, no test.
   * - fault_lost_bound_ack
     - An ack on the bound plane is not counted. The count check fails at
       once.
     - Check of the model only, no test.
   * - fault_no_flow_forward
     - Port 1 binds the shared flow entry. In the next cycle port 0 reads
       the committed count of zero and binds the entry to the other plane
       (D5b exposure).
     - Pending dispatches are forwarded. ``top_ord_flow_hash_collision``:
       completions of two ports that share a flow entry, on consecutive
       cycles.
   * - fault_same_cycle_bind
     - Ports 0 and 1 bind the shared entry in one cycle to two planes.
     - One dispatch per flow entry per cycle. Same test, with both
       completions offered in one cycle.
   * - fault_no_stream_forward, fault_rebind_pending
     - A P is chosen on the bound plane. While its write is pending the
       committed counts are equal, the stream rebinds, and the next P takes
       the new plane and passes the first (A2a).
     - Rebinding counts pending dispatches. ``top_ord_rebind_pending_write``:
       two non-RO writes of an idle stream a few cycles apart while the
       first plane loses its uplink credit.

Verification
============

The switch is checked against one transaction-level reference model that is
written from the Interface, Transaction ordering and Configuration registers
documents without reading the RTL. Where the model and the RTL disagree,
those documents decide which one is fixed. Expected values always come from
the model or from an independent implementation, never from the design.

All simulation runs on Verilator 5.052 with assertions on, from random
initial state, on fixed seeds. Every test line passes
``+verilator+rand+reset+2``, and the test runner refuses a line without it,
because the builds otherwise start from all-zero state. The testbenches are class based and use plain
classes, mailboxes and tasks. In the tables below a test "passes" when it
passes in ``make test``, and "not yet run" means that it has never run to a
result.

Unit testbenches
----------------

Each unit testbench checks its unit against a small model of that unit's
rules. All unit tests run in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 16 38 34 12

   * - Unit
     - What the testbench checks
     - Tests
     - State
   * - ``bpsw_buf``
     - Writer and reader at random load, cut-through reads, discard walks,
       fragmented free rows and bank jumps within a group, no cell lost or
       shared, the read stall rate and reset in mid-traffic
     - ``buf_random_ppl8``, ``buf_random_ppl2``, ``buf_frag_ppl8``,
       ``buf_frag_ppl2``, ``buf_linerate_ppl8``, ``buf_reset_ppl8``,
       ``buf_reset_ppl2``
     - passes
   * - ``bpsw_cfg``
     - Register reset values, access types and writes, completions, with
       and without back-pressure on the completion path, UR answers
       dropped at a link-down behind the one offered for injection, and the
       link stamp of every UR answer (the offered one keeps the stamp of
       the old link). Two drain completions queued together for requesters
       whose links went down after their requests arrived must each carry
       the count from its own event, not the requester's present count.
       In a stream of configuration requests, every third one to no
       function, each UR completion must carry the link-down count sent
       with its own request and every other completion no stamp.
     - ``cfg_registers_ppl2``, ``cfg_registers_ppl8``,
       ``cfg_registers_stall_ppl8``
     - passes
   * - ``bpsw_cfg`` with ``bpsw_err``
     - INTx collapse against a reference of wires and lines, wires
       deasserted at link-down and at containment, and the PME_TO_Ack
       gather
     - ``cfg_messages_ppl2``, ``cfg_messages_ppl8``,
       ``cfg_messages_stall_ppl8``
     - passes
   * - ``bpsw_cfg`` with ``bpsw_err``
     - UR events at ports 2 and 3, each arriving six cycles after its
       request's beat with the stamp of the link that the request came on,
       while the link falls d cycles after the beat for n cycles (d + n at
       most 5). No UR completion may be injected for the new link, and each
       must return its NP header. A request of the new link is still
       answered. The eight-port test adds back-pressure on the completion
       path.
     - ``cfg_ur_stamp_ppl2``, ``cfg_ur_stamp_ppl8``
     - passes
   * - ``bpsw_rx`` with ``bpsw_route``
     - Header decode and checks, routing, P2P redirect, error events and
       the credit advertisement with its minimum, ceiling and restarts
     - ``rx_directed``, ``rx_random_a``, ``rx_random_b``,
       ``rx_random_redirect``, ``rx_credit``, ``rx_np_minimum``,
       ``rx_enable_lookup``, ``rx_cpl_share``, ``rx_idle_share``,
       ``rx_np_topup_stored``
     - passes
   * - ``bpsw_rx``
     - VC0 NP holding all eight NP headers while VC1 is disabled, VC1
       enabled then and stepping only once a VC0 NP has used a header, and
       VC1 enabled while eight UR answers are held
     - ``rx_vc1_enable_np_full``
     - passes
   * - ``bpsw_rx``
     - A one-cycle link-down with seven or eight UR answers held, with VC1
       disabled and enabled: limits at zero in the first cycles after the
       link-up, and the step within 40 cycles once the held answers are
       dropped as the error unit drops them
     - ``rx_linkup_ur``
     - passes
   * - ``bpsw_rx``
     - With VC0 NP of both ports at its ceiling, TLPs with Fmt 101, 110
       and 111, a prefix ahead of Fmt 101 and two prefixes. No limit may
       move, and each is reported as a fatal event with its header and is
       not stored. One prefix (Fmt 100) ahead of a locked read is reported
       as malformed and returns its NP header.
     - ``rx_reserved_fmt``
     - passes
   * - ``bpsw_rx``
     - The link-down count that a UR event and the request's descriptor
       carry, for a request whose link falls d cycles after its beat for n
       cycles (d + n at most 5) and comes back before the event leaves. Both
       must carry the count from before the link-down, and a request of the
       new link the new count.
     - ``rx_ur_stamp``
     - passes
   * - ``bpsw_leaf``, ``bpsw_spine``
     - Allocation over six internal VCs, packets never interleaved within an
       internal VC on a lane, NP reservation, credit loops, the sustained
       rate of one internal VC, races and reset in mid-traffic. Every start
       cell keeps its sideband. In the random tests both values of the
       injected flag and all eight link-down counts must cross a fabric
       input buffer.
     - ``leaf_random_p8_s1``, ``leaf_random_p8_s2``, ``leaf_random_p2_s1``,
       ``leaf_random_p2_s2``, ``leaf_rate_p8``, ``leaf_rate_p2``,
       ``leaf_reset_p8``, ``leaf_reset_p2``, ``leaf_race_p8``,
       ``leaf_race_p2``, ``spine_fabric_p8_s1``, ``spine_fabric_p2_s1``,
       ``spine_fabric_p2_s2``, ``spine_fabric_p2_s7``, ``spine_rate_p8``,
       ``spine_rate_p2``, ``leaf_contend_p8``, ``leaf_contend_p2``,
       ``leaf_fill_p8``, ``leaf_fill_p2``
     - passes
   * - ``bpsw_leaf``, ``bpsw_spine``
     - Two VCs sharing one saturated downlink or plane after a tx stall,
       each with at least 40% of the cells, and the choice between two VCs
       of one input that both wait with credit, each with at least 45% of
       the grants, and a downlink VC that waits with credit passed over at
       most five times in a row, judged from the testbench's own record of
       the cells it sent
     - ``leaf_share_p8``, ``leaf_share_p2``, ``leaf_fair_p8``,
       ``leaf_fair_p2``, ``leaf_turn_p8``, ``leaf_turn_p2``,
       ``spine_share_p8``, ``spine_share_p2``
     - passes
   * - ``bpsw_leaf``
     - Every read port and downlink sending VC 1 packets of random length
       to one tx port, with tx credit returned late at times. A lane named
       for one input may stay idle for at most three cycles in a row while
       it shows a lane free with credit and another read port waits with a
       start for it.
     - ``leaf_named_p8``, ``leaf_named_p2``
     - passes
   * - ``bpsw_leaf``
     - The rate of one internal VC carrying packets of one to four cells,
       at least L/5 cells a cycle for L-cell packets (one start per VC in a
       fabric input buffer, five-cycle credit loop), from a read port through
       an uplink into the testbench's spine buffer and from a downlink buffer
       to the tx lanes. The rate from a read port to the tx lanes is
       reported only.
     - ``leaf_short_rate_l1_p8``, ``leaf_short_rate_l2_p8``,
       ``leaf_short_rate_l3_p8``, ``leaf_short_rate_l4_p8``,
       ``leaf_short_rate_l1_p2``, ``leaf_short_rate_l2_p2``,
       ``leaf_short_rate_l3_p2``, ``leaf_short_rate_l4_p2``
     - passes
   * - ``bpsw_leaf``, ``bpsw_spine``
     - The rate of one internal VC carrying packets of one to four cells and
       of nine cells through the fabric bench's leaves and spines, at least
       L/5 cells a cycle (1 for nine cells) into a spine input buffer, out of
       the spine into a downlink buffer and on to the tx lanes
     - ``spine_short_rate_l1_p8``, ``spine_short_rate_l2_p8``,
       ``spine_short_rate_l3_p8``, ``spine_short_rate_l4_p8``,
       ``spine_short_rate_l9_p8``, ``spine_short_rate_l1_p2``,
       ``spine_short_rate_l2_p2``, ``spine_short_rate_l3_p2``,
       ``spine_short_rate_l4_p2``, ``spine_short_rate_l9_p2``
     - passes
   * - ``bpsw_tx``
     - Two lanes of one class each at one cell a cycle, two start cells in
       one cycle, egress ordering across P, NP and Cpl, partner credit gating
       with the nullify refund, VC weights (each VC's share of a saturated
       link at fields 2 and 0 and at 0 and 0, within 2 points of the
       weighted share, also with granted TLPs held 20 cycles before they
       reach the lanes as the read port and fabric hold them, and an idle
       VC1 taking none), Max Payload Size drops, the
       containment drain (every ``EV_CONTAIN_NP`` event with the ingress
       port and link-down count of the NP's start cell, whether it was
       dropped from staging or lost on the link, and every other event with
       a zero count), latency, rate, and reset with requests and grants
       in flight. Egress credit: whole grants in arrival order, four leaves
       asking for 17 cells with less than two grants free, release after
       idle, NP held at zero for 5,000 cycles while P and Cpl keep the link
       busy, VC0 P held at zero while it asks for more than the pool and
       eight 17-cell VC1 writes must leave within 4,000 cycles (also with
       only the data credits of VC0 P at zero), TLPs cut
       short, a 17-cell ask granted within 400 cycles while 9-cell asks of
       three other classes arrive faster than the link drains them (also
       with two ports per leaf), and after every test the whole pool lent
       and nothing beyond it. The leaf model asks for one TLP per TLP plus
       one per cell added to reach the least ask, spends one TLP of its
       balance per TLP, gives back cells and TLPs together and gives back
       its idle balances at a recall. Every grant must carry the cells
       asked and from one TLP up to the TLPs asked. In the random, cut,
       stall, room, cover, recall and trim tests every P or Cpl grant must
       also fit the partner's available headers beside the TLPs still lent,
       by the bench's count, and the lender's lent TLP count must equal the
       bench's whenever grants, releases and link beats have been quiet for
       eight cycles
     - ``tx_random_s1``, ``tx_random_s2``, ``tx_random_rr``, ``tx_case2``,
       ``tx_mps``, ``tx_drain``, ``tx_drain_slow``, ``tx_latency``,
       ``tx_rate``, ``tx_reset``, ``tx_partial``, ``tx_lanes17_rate``,
       ``tx_ack_burst``, ``tx_ecr_order``, ``tx_ecr_four_leaves``,
       ``tx_ecr_release``, ``tx_ecr_np_stall``, ``tx_ecr_vc_stall``,
       ``tx_ecr_cut``, ``tx_vc_weights_3to1``, ``tx_vc_weights_1to1``,
       ``tx_vc_weights_idle``, ``tx_vc_weights_3to1_delay``,
       ``tx_vc_weights_1to1_delay``, ``tx_ecr_vc_stall_data``,
       ``tx_ecr_shared_wait``,
       ``tx_ecr_shared_wait_p2``
     - passes
   * - ``bpsw_tx``
     - A class that takes the shared remainder while it sends and then
       stalls at its link. Its partner gives credit for eight 17-cell TLPs,
       in header and data credits or in data credits alone, and returns
       none, while three leaves queue 36 such TLPs. Eight 17-cell TLPs of
       another class must then leave within 4,000 cycles and start on both
       lanes, the stalled class must have sent exactly eight, and it may
       keep at most 18 cells of the remainder beyond its reserve while the
       other class moves. VC0 Cpl
       stalls and VC0 P moves with VC1 disabled (also with data credits
       alone, and with two ports per leaf) and enabled, and VC0 P stalls
       while VC1 P moves.
     - ``tx_ecr_cpl_stall``, ``tx_ecr_cpl_stall_data``,
       ``tx_ecr_cpl_stall_p2``, ``tx_ecr_cpl_stall_vc1``,
       ``tx_ecr_p_stall_vc1``
     - passes
   * - ``bpsw_tx``
     - Two classes take the shared remainder while they send and then stall
       at their links, each as in the test above, while a third class has
       a window of 32 header and 512 data credits. Eight 17-cell TLPs of
       the third class must then leave within 4,000 cycles and start on
       both lanes, each stalled class must have sent exactly eight, and
       together they may keep at most 18 cells of the remainder beyond their
       reserves while the third class moves. The Cpl classes of both
       VCs stall while VC0 P moves (also with data credits alone, and with
       two ports per leaf), and VC0 P and VC1 Cpl stall while VC1 P moves
       (also with data credits alone).
     - ``tx_ecr_two_stall``, ``tx_ecr_two_stall_data``,
       ``tx_ecr_two_stall_p2``, ``tx_ecr_two_stall_p``,
       ``tx_ecr_two_stall_p_data``
     - passes
   * - ``bpsw_tx``
     - The same with the third class's partner window at 16 header and
       256 data credits, with the Cpl classes of both VCs stalled while VC0
       P moves and with VC0 P and VC1 Cpl stalled while VC1 P moves (each
       also with data credits alone). The smaller windows 8/128, 4/64 and
       1/32 and the data-limited 32/40 run the same way.
     - ``tx_ecr_two_stall_w16``, ``tx_ecr_two_stall_w16_data``,
       ``tx_ecr_two_stall_p_w16``, ``tx_ecr_two_stall_p_w16_data``,
       ``tx_ecr_two_stall_w8``, ``tx_ecr_two_stall_w4``,
       ``tx_ecr_two_stall_w1``, ``tx_ecr_two_stall_d40``,
       ``tx_ecr_two_stall_p_w8_data``, ``tx_ecr_two_stall_p_w4_data``,
       ``tx_ecr_two_stall_p_w1_data``, ``tx_ecr_two_stall_p_d40_data``
     - passes
   * - ``bpsw_tx``
     - VC0 P stalls after sending what its partner allowed while VC0 Cpl
       idles with a window of 32 header and 512 data credits, and eight
       17-cell TLPs of VC1 P, whose partner gives the window named, must
       leave within 4,000 cycles. In the last test VC0 Cpl, with a
       32-header window, has completions queued behind the stalled P
       instead.
     - ``tx_ecr_guard_p_stall_vc1``, ``tx_ecr_guard_p_stall_w8``,
       ``tx_ecr_guard_p_stall_w4``, ``tx_ecr_guard_p_stall_w1``,
       ``tx_ecr_guard_p_stall_d40``, ``tx_ecr_cpl_behind_p_stall``
     - passes
   * - ``bpsw_tx``
     - The partner stops returning one class's credits at random points,
       eight times a test. 1,500 cycles after each stop the stopped classes
       may keep at most 18 cells of the remainder beyond their reserves in
       staging, in the fabric or as balances, because everything lent within
       the credit left at the stop leaves and the rest is lent only within
       that bound. The lender's lent cells
       and lent TLP count must then equal the bench's count of balances and
       granted TLPs not yet sent. Single-cell TLPs on VC0 and VC1, a data-limited window, mixed sizes,
       and a Cpl class stopped together with the P class of its VC.
     - ``tx_ecr_cover_one_cell``, ``tx_ecr_cover_one_cell_vc1``,
       ``tx_ecr_cover_data``, ``tx_ecr_cover_mixed``,
       ``tx_ecr_cover_cpl_behind_p``
     - passes
   * - ``bpsw_tx``
     - A class whose partner gives one header and 32 data credits sends
       80 single-cell TLPs, each asked as 9 cells and 9 TLPs. Every grant
       must be trimmed to one TLP and every TLP must be sent. In every tx
       test the classes lent beyond their partner's credit, by the bench's
       TLP and credit counts, may keep at most 18 cells of the remainder
       beyond their reserves whenever the link has been quiet for eight
       cycles.
     - ``tx_ecr_trim_w1``
     - passes
   * - ``bpsw_tx``
     - VC1 P and VC1 Cpl send one single-cell TLP from each of the four
       leaves every 180 to 220 cycles, so each leaf keeps a 9-cell balance
       of each that the idle release never returns, while 17-cell VC0 P
       writes covered by their partner arrive every 60 cycles. The lender
       must recall the idle balances, and every VC0 P ask must be granted
       within 400 cycles.
     - ``tx_ecr_recall``
     - passes
   * - ``bpsw_tx``
     - A small-window class keeps asking for a few cells at a time while a
       17-cell request of another class waits, and two small-window classes
       asking for 17 cells beside two stalled classes. Every waiting TLP
       must be sent within the test's bound.
     - ``tx_ecr_room``, ``tx_ecr_claim_room``
     - passes
   * - ``bpsw_tx``
     - VC weights with each VC fed from one leaf, whose asks cover two
       256-byte writes and come 8 cycles after each grant, with 12 cycles
       from a grant to staging and the link ready in 82% of cycles. The two
       VCs must use the part of the ready cycles that the Interface document
       (Transmit interface) gives. VC0 must take its weighted share within 2
       points at fields 2 and 0 and at 3 and 1, and when it is offered one
       write every 30 cycles at fields 2 and 0, it must send the writes
       offered in the window within five, and at most four of them may wait
       at the end of the window. In the mixed tests only the leaf of one VC
       asks for two writes: VC1 at fields 2 and 0 and at 7 and 0, VC0 at 2
       and 0 and at 3 and 1. The long-loop test has 20 cycles from a grant
       to staging and asks 12 cycles after each grant.
     - ``tx_vc_weights_3to1_leaf``, ``tx_vc_weights_2to1_leaf``,
       ``tx_vc_weights_light_leaf``, ``tx_vc_weights_3to1_mixed``,
       ``tx_vc_weights_3to1_mixed_vc0``, ``tx_vc_weights_2to1_mixed_vc0``,
       ``tx_vc_weights_8to1_mixed``, ``tx_vc_weights_3to1_long_loop``
     - passes, except ``tx_vc_weights_8to1_mixed`` and
       ``tx_vc_weights_3to1_long_loop`` (known issues)
   * - ``bpsw_tx``
     - UR completions of the port's own requests held in staging by a link
       that takes no beat, across nine one-cycle link-downs. Those stamped before a
       link-down, whether staged at it or arriving after it, must be neither
       sent nor reported. Those stamped after it must be sent, with the
       stamp cleared, once the partner grants credit for exactly them.
     - ``tx_own_ur_linkdown``, ``tx_own_ur_linkdown_p2``
     - passes
   * - ``bpsw_tx``
     - The same for UR completions that other ports injected
       (``cell_sb_t.inj`` set, another ``src_port``), as the drain
       completions of a contained or down egress port are.
     - ``tx_remote_ur_linkdown``, ``tx_remote_ur_linkdown_p2``
     - passes
   * - ``bpsw_ordq``
     - Pass and bypass choice against the ordering table, P-ahead counts
       across sequence-number wrap, the broadcast side register, the local
       path, read ports with one open packet per internal VC and reset.
       Each packet handed to the read port, and each discard or
       configuration request handed to the walker, carries its
       descriptor's link-down count.
     - ``ordq_random_p8_s1``, ``ordq_random_p8_s2``, ``ordq_random_p2_s1``,
       ``ordq_random_port0_p8``, ``ordq_random_port0_p2``,
       ``ordq_bcast_p8``, ``ordq_bcast_p2``, ``ordq_seq_wrap``,
       ``ordq_seq_wrap_p2``,
       ``ordq_local_path_p8``, ``ordq_local_path_p2``, ``ordq_reset_p8``,
       ``ordq_reset_port0_p2``, ``ordq_ahead_any_p_p8``,
       ``ordq_ahead_any_p_p2``
     - passes
   * - ``bpsw_ordq_rdp``, ``bpsw_leaf``
     - Random traffic from every read port of a leaf against a behavioral
       buffer. Every cell must reach its output intact, with the sideband
       of its packet, including the injected flag and link-down count that
       the read port was handed. Each configuration cell must reach the
       configuration port with the link-down count of its walk.
     - ``rdp_random_p8_s1``, ``rdp_random_p8_s2``, ``rdp_random_p2_s1``,
       ``rdp_cut_through_p8``, ``rdp_reset_p8``
     - passes
   * - ``bpsw_ordq_rdp``
     - A broadcast from port 0 freed while two configuration requests wait
       for a configuration unit that takes nothing
     - ``rdp_cfg_bcast_p8``
     - passes
   * - ``bpsw_ordq_rdp``
     - Broadcasts queued behind one another, each started in the cycle the
       read port reports the previous one freed
     - ``rdp_bcast_queue_p8``, ``rdp_bcast_queue_p2``
     - ``rdp_bcast_queue_p8`` passes
   * - ``bpsw_ordq_rdp``
     - A head packet whose lane other inputs hold, passed by the packet
       behind it to another egress port, and a head whose lane names the
       read port next owner, which no later packet passes
     - ``rdp_pass_p8``, ``rdp_named_p8``
     - passes
   * - ``bpsw_ordq_rdp``
     - A head stalled behind another input's packet on its uplink, a later
       packet of its internal VC to another egress port that completes
       meanwhile, and a packet to the head's egress port over a free plane
       that stays behind the head, also with a reset in the middle of a
       round. In every other round that packet is queued right behind the
       head, so the later packet must pass both
     - ``rdp_stall_pass_p8``, ``rdp_stall_pass_p2``,
       ``rdp_stall_pass_reset_p8``, ``rdp_stall_pass_reset_p2``,
       ``rdp_reset_p2``
     - passes
   * - ``bpsw_ordq_rdp``, ``bpsw_leaf``
     - A second set of read ports and leaf (the ``TWIN`` build), started
       from another random power-up state and fed the same inputs, except
       that each copy gets don't-care fields of its own on the hand-over
       and walk inputs while their valids are low. Every output of the two
       copies must agree in every cycle out of reset, payloads while they
       are valid, under random traffic and with a reset in mid-traffic.
       The first two tests differ only in the power-up state.
     - ``rdp_twin_p2_s1``, ``rdp_twin_p2_s2``, ``rdp_twin_reset_p2``
     - passes
   * - ``bpsw_plsel``
     - Path rules, bound-plane dispatch and ack counts, off-bound counts,
       flow-table binds that collide, IDO bounds, rebinding with a write
       pending, plane choice, a ready request asked in every phase of
       the same-cycle rotation beside refused requests of another port, a
       request that loses no egress port to one whose flow entry is full,
       and egress credit against a modelled tx: four leaves asking for
       17 cells of a 17-cell pool, a grant for two TLPs spent only by the
       port that asked until its second spend or a request of that port
       that the rest does not cover, release after idle, NP credit held for
       5,000 cycles, small leftover balances on every leaf, zero-load
       latency with and without an ask, a request in the first cycle
       after reset, a read to a fifth stream while four reads held for
       NP credit keep every wait slot of their port, and streams of
       9-cell writes from every port to one leaf that move to new egress
       ports, where no rebind may take a plane that another stream holds
       while a free plane exists and two streams may share a plane in at
       most 1% of the cycles after the first 400 of each round. A port
       that holds a grant smaller than its next TLP, after a one-TLP ask
       or after the first spend of a two-TLP ask, while another port waits
       for the same balance must give up the hold. The waiting port must
       be granted within 60 cycles and ahead of the holder, and the holder
       within 120. Two ports that ask for one balance in consecutive
       decision cycles must each see the other's spend or ask: of 8 cells
       left, 5 and then 5 cells leave the second write short, 3 and then 3
       cells are both granted without delay, and an ask for 17 cells leaves
       nothing for a 2-cell write in the next cycle. A grant of 1, 2 or 3
       TLPs for an ask of 9 cells and 9 or 8 TLPs must start exactly that
       many 1- or 2-cell writes without another ask, its leftover cells
       must go back within one sweep, and the next write must ask again.
       A first recall must leave the balances that their grants just put in
       use, unless an idle tick falls in the wait. A second recall must then
       bring back every balance of its egress port that was not used in
       between within one sweep, and keep one that was spent in the cycle
       of the recall or in the cycle before it, or held for a two-TLP ask,
       until a third recall brings it back. No recall may touch the balance
       of another egress port. In the random tests the tx
       model grants fewer TLPs than asked and recalls at random, and the
       bench checks every spend against the count, every give and count
       given back, the count of every ask, and that unspendable balances,
       and balances recalled without use since the last recall or idle tick,
       go back within one sweep. Every
       test also checks that a stream whose plane another stream holds is
       refused while it has writes in flight and a free plane would be
       found, and that it leaves the plane once drained. Only
       ``plsel_random_p8_s1`` reaches that hold in a form the bench can
       judge (known issue ``plsel_shared_hold_unchecked``)
     - ``plsel_random_p8_s1``, ``plsel_random_p8_s2``,
       ``plsel_random_p2_s1``, ``plsel_random_p2_s2``,
       ``plsel_flow_collision_p8``, ``plsel_flow_collision_p2``,
       ``plsel_ro_burst_p8``, ``plsel_ro_burst_p2``, ``plsel_reset_p8``,
       ``plsel_ido_bound_p8``, ``plsel_ido_bound_p2``,
       ``plsel_rebind_pending_p8``, ``plsel_rebind_pending_p2``,
       ``plsel_reset_p2``, ``plsel_local_c1_p8``, ``plsel_local_c1_p2``,
       ``plsel_local_np_writes_p8``, ``plsel_plane_choice_p8``,
       ``plsel_plane_choice_p2``, ``plsel_steady_conflict_p8``,
       ``plsel_steady_conflict_p2``, ``plsel_conflict_room_p8``,
       ``plsel_conflict_room_p2``, ``plsel_ecr_pool_p8``,
       ``plsel_ecr_pool_p2``, ``plsel_ecr_release_p8``,
       ``plsel_ecr_release_p2``, ``plsel_ecr_np_stall_p8``,
       ``plsel_ecr_np_stall_p2``, ``plsel_ecr_e1_p8``, ``plsel_ecr_e1_p2``,
       ``plsel_ecr_latency_p8``, ``plsel_ecr_latency_p2``,
       ``plsel_ecr_hold_wait_p8``, ``plsel_ecr_hold_wait_p2``,
       ``plsel_ecr_back_to_back_p8``, ``plsel_ecr_back_to_back_p2``,
       ``plsel_ecr_trim_p8``, ``plsel_ecr_trim_p2``,
       ``plsel_ecr_recall_p8``, ``plsel_ecr_recall_p2``,
       ``plsel_wait_slots_p8``, ``plsel_wait_slots_p2``,
       ``plsel_plane_bind_p8``, ``plsel_plane_bind_p2``
     - all pass in the last run of these tests

Top-level environment
---------------------

The top-level testbench drives every port through a DLL bus functional
model (BFM). Each test takes ``+test``, ``+seed`` and ``+cycles``. The last
is the cycle watchdog, and a test that reaches it fails with the TLPs it
still waits for. ``+trace`` prints every TLP as it enters and leaves. Every test prints its progress and ends with the line
``N passed, N failed``.

The receive BFM sends per-port sequences against the switch's credit
advertisement. It sees the limits a programmable number of cycles late
(up to the 480-cycle credit loop) and keeps the beats of a TLP on
consecutive cycles. Once the limits of a class have stayed unchanged for
longer than that delay, the delayed view must show them, and the BFM fails
the test if the head TLP of the class fits the current limits but not the
delayed ones. It picks round robin among its six class queues, so TLPs of
different classes can enter in another order than the test queued them. It
also checks the advertisement rules of the Interface document, section
"Credit advertisement", as listed below.

.. list-table:: Credit advertisement checks
   :header-rows: 1
   :widths: 35 65

   * - When
     - Check
   * - First nonzero limits after reset, a link-up or VC1 Enable
     - Every class is exactly at its minimum.
   * - Every cycle with the link up
     - Limits only grow, and no class has more outstanding than its
       ceiling.
   * - Every cycle with the link up
     - The outstanding credits of all six classes, counted in half cells,
       fit the port's reservation. Stored TLPs are not counted, so this
       checks only part of the rule.
   * - Every cycle with the link up
     - At most eight NP headers are outstanding over both VCs.
   * - Link down
     - The limits fall to zero and stay there until the link comes up. The
       Interface document gives no delay, so the test prints it and fails
       only if the limits are still not zero 64 cycles after the link went
       down.
   * - VC1 disabled for 200 cycles
     - The limits of VC1 read zero.
   * - After the switch has drained
     - Every class of every enabled VC has between its minimum and its
       ceiling outstanding.

The transmit BFM takes beats at the link rate of 26.25 bytes a cycle and
returns partner credits after a programmed delay. A class of partner
credit can be finite, held (nothing returned until released) or infinite.
It checks that a TLP starts only within partner credit and that beats and
flags follow the transmit rules. A device model behind every port answers
the non-posted requests it receives, splitting reads into completions at
64-byte boundaries and interleaving tags. Configuration and error stimulus
goes through port 0 as configuration requests.

The reference model routes every TLP with the configuration in force when
its first beat enters. It predicts the egress port, the Type 1 to Type 0
conversion, configuration and UR completions, MSI writes, drops and
containment. A memory request must pass the Command register enables of
every bridge it crosses, while the windows decode whatever the Command
register holds. A test can track one configuration write on port 0. From
the cycle in which the write's first beat enters until the first beat of its
completion leaves port 0, the model routes every TLP under both the old and
the new value, and outside that span only under the value in force. Where
the two differ, the scoreboard accepts either outcome, and exactly one of
them must arrive. The model collapses INTx messages and gathers PME_TO_Ack
messages as the section "Messages terminated by the switch" of the Interface
document gives, and contains a downstream port that receives a reserved Fmt
and Type. A broadcast copy for a port whose link or containment changes
while the broadcast is in the switch may be sent or dropped (Interface,
Where requests meet), so the scoreboard accepts either. The broadcast
counts as in the switch while any of its copies is still predicted.

A TLP whose first beat enters from six cycles before to two cycles after a
change of its egress port's ``i_link_up`` is looked up within four cycles
of the change, so either link state may route it (Interface, Routing). The
model then routes it under both states, and where the two differ the
scoreboard accepts either outcome. A forward to a port whose link is down
is handled as at a link-down. Exactly one outcome must arrive when each is
a TLP that must leave, such as a read and its UR completion, and otherwise
both are optional.

The model follows the link-down count that a request takes at its first
beat (Interface, Link down and link up). When a port's link goes down, every
UR completion still predicted for a request that the port received before
is removed, and a kind 6 UR completion that a contained or downed egress
makes later for such a request is not predicted at all. Either one then
fails the test as unexpected if it leaves. It is accepted again, as
optional, only after eight further link-downs of the port, when the
three-bit count has wrapped back to its stamp.

The scoreboard matches every TLP that leaves against the model and reports
any lost, duplicated, corrupted or unexpected TLP. The ordering checker
flags every pair of delivered TLPs of one ingress port, egress port and TC
that the ordering table forbids, as the Transaction ordering document
applies it. The order of arrival is the order in which the first beats
entered the ingress port. Completions of one transaction are matched by
requester ID and the whole 10-bit tag, and random traffic and the memory
requests of every test draw 10-bit tags, stepping bits 9 and 8 fastest so
that requests in a row differ only there. Completions of configuration
requests with different tags may leave port 0 in any order.

A delivered TLP is matched to the earliest equal prediction at its egress
port. Two TLPs that are equal in every header field and payload byte cannot
be told apart at the port, so a swap of them around a third TLP of their
stream would go unseen. The memory writes and the random posted messages
that the tests build therefore carry a running number of their source port
in the Tag field, which the switch forwards unchanged and does not
interpret. Two such writes of one stream with equal address and payload
then still differ, and a swap of them is flagged like any other pass. Reads
and AtomicOps are told apart by their transaction ID, and the completions
of one transaction by their byte count. Where two equal predictions of one
stream are still pending with another TLP of that stream between them and
the ordering table keeps them in order, the scoreboard counts an ambiguous
match. Every test prints that count at its end and fails unless it is zero.
``top_sb_swap_check`` runs the scoreboard alone on a numbered and an
unnumbered twin of a write delivered ahead of the write between them.

Every test checks the posted bound of the Interface document (section
"Ordering") with two counts. Each fails the test when it passes 2,000
cycles.

* The idle count takes, for each posted TLP and completion in the switch,
  the cycles in which its egress link is idle
  and the partner holds credits of its VC and class for a 512-byte TLP,
  while some non-posted request waits for partner credits and no posted TLP
  or completion does.
* The progress count takes, for each posted TLP, the cycles in which its
  egress link is up, idle and not held by the test, and the partner holds
  P credits of its VC for a 512-byte TLP. It runs from the first step of
  16 cycles that starts with no older P of the TLP's stream and fewer than
  eight older TLPs of its ingress port, VC and class in the switch. TLPs
  that a test has made optional, for example at a link-down, count as
  gone.

The progress count therefore follows the posted bound as the Interface
document words it, whatever class holds the egress back.
``top_sb_progress_check`` runs the scoreboard alone on a write at an
egress that idles with P credits, and on five variants of it. A test can
also set an age bound, and a posted TLP or completion that has not left
2,000 cycles after it entered is then reported too, except at an egress
port whose partner credits the test holds. The tests that set the age bound
keep the egress below its link rate (``top_np_credit_zero``,
``top_ord_local_np_zero``, ``top_bcast_vc1_held``, ``top_ord_b4_pass``,
``top_ecr_np_zero``). Both counts take only TLPs that have entered the
switch, so a posted TLP that waits at its partner for an advertisement is
not counted. Each test prints the longest of each count it saw. A test
that does not drain in time prints the TLPs still in the switch, and every
TLP that a partner still holds with its class, the limits the BFM judged it
against, the current limits and the cycle since which they hold.

Header decode and completion synthesis are also checked against vector
files whose headers are packed and unpacked by cocotbext-pcie's ``Tlp``
class, an implementation independent of the design.
``scripts/gen_hdr_vectors.py`` generates ``dv/tests/cases/hdr_vectors.txt``.

In the utilization tests every port offers 256-byte writes at the link
rate, and the receive BFM sees the advertisement 480 cycles (800 ns) late,
so the whole 800 ns loop lies outside the switch and the time the switch
takes to free a TLP comes on top of it. Each test prints the load offered at
ingress next to the egress utilization. The tests accept ``+perf_start``
and ``+perf_stop`` (cycles from the start of simulation). The load then
starts 4,000 cycles before ``+perf_start`` and is measured between the two,
and the test fails if the window is not 20,000 cycles or the set-up ends
too late for the warm-up.
``+perf_probe`` is passed on to the per-hop probe of the top level, which
prints its own counters for the same window in the same log. Per egress
port these include the mean staging occupancy, the cycles with an egress
credit ask outstanding from any leaf, the cycles with a request refused for
egress credit alone, and the asks with their mean cells and their mean delay
from leaving plane selection to reaching the balance. Per read port the
probe counts the cycles in which it holds no granted packet, and per leaf
the cycles in which two ports that dispatched in the last 32 cycles hold one
plane.

The probe also splits, per egress port and averaged over the window, the
egress credit that the port's tx has lent out of its 64 staging cells.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Cells counted
   * - ``free``, ``lent``
     - Not lent, and lent (the lender's count of each internal VC, summed)
   * - ``leaf0`` to ``leaf3``
     - Unspent balances of each leaf's plane selection
   * - ``network``
     - A grant on its way to the leaf, and balances given back on their way
       to the lender or in its input register
   * - ``unstarted``
     - Granted to TLPs whose start cell the leaf has not yet taken from the
       read port
   * - ``fabric``
     - Granted to started TLPs and not yet written into staging
   * - ``staged``
     - Held in staging
   * - ``asks_waiting``, ``cells_asked``
     - Asks queued at the lender and the cells they ask for, which hold no
       credit because an ask gives the leaf's balance back

Balances, the networks, staging and the lent count are read from the design.
The ``unstarted`` and ``fabric`` parts come from running totals since reset
of the cells that plane selection spent, the start cells that the leaf took,
the cells written into staging and the cells that tx returned for TLPs cut
short. Every cycle from reset, whether or not a window is given, the probe
checks that the parts add up to the lent count for every egress port, and
the test fails at the first cycle in which they do not.

With ``+perf_probe`` the probe also checks every lender in every cycle
against the split of its pool (Architecture, section "Egress credit" under
"Egress"). No more than 64 cells may be lent in all, and no more than 8 to
an NP class. The P and Cpl classes may hold no more than 32 cells between
them beyond their 4-cell reserves. The test fails at the first cycle in
which a lender exceeds one of these limits.

The probe also counts, from reset, the pipeline hazards in the table below.
Every test run with ``+perf_probe`` prints the counts at its end, and a test
that aims at a hazard fails unless it meets it a set number of times, so
that a change of the design that moves its stimulus away from the hazard is
seen. The random and stress tests, ``top_ord_multi_cpl``,
``top_ido_two_req`` and ``top_ord_ro_burst`` also run with ``+perf_probe``,
because they meet several of these hazards, so that the egress credit checks
apply to them too.

.. list-table:: Hazard counts of the probe
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Event
   * - ``HZ_SPEND_BACK_TO_BACK``
     - Plane selection spends from one egress credit entry in two
       consecutive cycles.
   * - ``HZ_SPEND_SAME_CYCLE``
     - Two spends from one entry in one cycle, which the design should
       never make.
   * - ``HZ_SPEND_AT_GRANT``
     - A spend from an entry in the cycle in which the lender's grant for
       it arrives or in one of the two cycles after.
   * - ``HZ_GIVE_AFTER_SPEND``
     - A leaf gives back the balance of an entry, by an ask or a release,
       within three cycles of a spend from it.
   * - ``HZ_RELEASE_AT_REQUEST``
     - A leaf releases the balance of an entry within three cycles of a
       request for it that is spent or refused for egress credit alone.
   * - ``HZ_RETURN_AT_GRANT``
     - A lender grants in a cycle in which its link takes a beat, or in the
       cycle after, so that staging is freed while it lends.
   * - ``HZ_STREAM_BACK_TO_BACK``, ``HZ_STREAM_PLANE_SWITCH``
     - Remote grants of one stream in consecutive cycles, and those of them
       that take another plane than the grant before.
   * - ``HZ_READ_AT_FULL``, ``HZ_REFUSE_AT_FULL``
     - A read port reads the buffer, or the leaf refuses one of its cells,
       while the port reports no room for granted packets in some internal
       VC.
   * - ``HZ_POOL_CONTENDED``
     - A lender has 48 cells or more lent while asks of two or more leaves
       wait.

The same table gives the mean cycles from a TLP's grant at plane selection
to the leaf taking its start cell from the read port (``to_start``), to the
start cell's write into staging (``to_stage``), and to its end cell's read
out of staging (``to_leave``), over the events of the window. The probe
matches each event to a grant in order per stream and internal VC, and at
staging per egress port and internal VC, which is exact for ordered traffic
such as the writes of the utilization tests and keeps the means of any
other traffic. An event that finds no grant to match fails the test.

Top-level tests
---------------

The tests run at two ports per leaf and two planes (``top_small``), and
those whose name ends in ``_full`` and the performance tests run the full
build (``top_full``). The known-issues list names every one of them that
fails. The last column names the rows of the Design review document that
the test is meant to check.

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Test
     - What it checks
     - Rows
   * - ``top_smoke``, ``top_smoke_full``
     - One write and one read across leaves.
     -
   * - ``top_bringup``, ``top_bringup_full``
     - Writes and reads between the first and last port of every leaf,
       with 32-bit and 64-bit addresses.
     -
   * - ``top_random``, ``top_random_seed71``, ``top_random_seed72``,
       ``top_random_full``
     - Mixed traffic of every kind and TC on both VCs, with VC1 enabled on
       every port and TC4 to TC7 mapped to it, throttled credits in both
       directions, partner classes held for up to 1,800 cycles,
       configuration reads and broadcasts. The test sends 200 TLPs a port
       unless ``+tlps`` gives another total, and it fails if no pair on
       VC1 was checked. The three runs at two ports per leaf differ only in
       the seed.
     - R1, R2
   * - ``top_stress_seed*``, ``top_stress_short_seed*``
     - Mixed random traffic of every kind and TC on both VCs, with RO, IDO
       and 10-bit tags, extra 512-byte and 1-DW writes and 4 KiB reads,
       random partner credits and return delays, and VC weights other
       than 1:1 at about half the ports. Beside the load, one partner
       credit class of a random port and VC is held at a time for 50 to
       3,000 cycles, and a held NP class for 3,000 to 10,000 cycles a third
       of the time, so that its credits sit at zero. A random downstream
       port's link goes down for 100 to 1,600 cycles twice in mid-traffic.
       Every TLP in the switch must leave within 20,000 cycles of the later
       of its entry and the end of the last stall or link-down at its
       egress port, and within 2,000 cycles counted in steps of 4 cycles
       only while its egress link is idle and up, with partner credits of
       all three classes of its VC and nothing held. That count starts at
       the first step in which the switch holds no older TLP of the TLP's
       stream that it may not pass, by the ordering table as the
       Transaction ordering document applies it, and fewer than
       eight older TLPs of its ingress port, ingress VC and class. A
       broadcast counts as a P of every stream of port 0 until its last
       copy has left, and no P passes it. Older TLPs only leave, so the
       count never closes again. The stalls go on until the partners have
       sent every queued TLP. After that, once every stall has ended, the
       switch must drain within 80,000 cycles. The test sends 150 TLPs
       a port unless ``+tlps`` gives another total, and the
       ``top_stress_short_seed*`` tests send 400 TLPs in all. Each test
       differs only in the seed, and every seed that failed is kept.
     - R1, R2
   * - ``top_random_vc1``
     - As ``top_random``, but with the odd TCs mapped to VC1 on every port,
       and every port sending on TC0 to TC3 to two destinations, one on its
       own leaf and one on the next. Many TLPs of one stream are then in
       the switch at once on both VCs, so that the ordering checker
       examines pairs on VC1 under load.
     - R1, R2
   * - ``top_ord_ro_burst``, ``top_ord_ro_burst_full``
     - A burst of RO writes onto congested planes, then a non-RO write, a
       read and more writes of the same stream.
     - R1
   * - ``top_ord_multi_cpl``, ``top_ord_multi_cpl_full``
     - Reads of up to 4 KiB answered by 64-byte completions interleaved
       with other tags and with writes.
     -
   * - ``top_np_credit_zero``, ``top_np_credit_zero_full``
     - Egress NP header credits at zero for more than 4,000 cycles with
       reads queued and writes behind them, on another leaf. No NP may
       leave, and every posted TLP must leave within the 2,000-cycle
       bound.
     - R7
   * - ``top_ord_local_np_zero``
     - The same with the egress port on the ingress port's leaf.
     - C1
   * - ``top_ord_local_read_after_write``
     - Writes to a port of the same leaf held by zero P credit, then a read
       that must stay behind them.
     - C1
   * - ``top_ord_read_after_waiting_write``
     - The same across leaves, with IDO and RO writes that may pass.
     - R1, C1
   * - ``top_ido_two_req``, ``top_ido_two_req_full``
     - IDO and plain writes of two requesters over one port pair, with
       reads and congestion.
     -
   * - ``top_ord_ido_same_requester``
     - An IDO write after a plain write of the same requester, which may
       not pass it.
     - R1
   * - ``top_seq_wrap``
     - P credits of one egress held while 300 TLPs pass to other ports,
       then a read and a write to that egress.
     - R2
   * - ``top_ord_flow_hash_collision``
     - Completions of two ports whose flows share a flow-table entry.
     - R6
   * - ``top_ord_rebind_pending_write``
     - Two writes of an idle stream a few cycles apart under changing
       load.
     -
   * - ``top_ord_atomic_mix``
     - AtomicOps and reads of one stream interleaved while the rest of the
       leaf loads both planes, so that either may pass the other. Then
       128-bit CAS from every port of the other leaves are held three times
       at a port with no NP header credit, where none may leave, and
       released at once.
     -
   * - ``top_ord_ro_atomic_pass``, ``top_ord_ro_atomic_pass_full``
     - Writes held at an egress port with no P credit, then an AtomicOp
       with RO, one without RO and a read of the same stream, six times. In
       every round the RO AtomicOp must leave ahead of some of the writes
       (C2b, which the switch uses), and the other two behind all of them.
       The read may wait at its sender for an NP header until the writes
       are released, because the stored AtomicOp covers the NP minimum
       while the reservation is full (Interface, Credit advertisement).
     -
   * - ``top_ord_cpl_then_atomic``
     - From every downstream port and on both VCs, a completion and then an
       AtomicOp to port 0, whose NP credits are held. Every completion must
       leave while its AtomicOp is still held (C5 kept).
     -
   * - ``top_ord_b4_pass``
     - Rounds of one to four writes across leaves, then as many pairs of an
       AtomicOp without RO and a read of the same stream. The requests wait
       for the acks of the writes and may be released in either order. The
       test fails unless a read leaves ahead of an earlier AtomicOp in at
       least one of its 64 rounds (B4 passed).
     -
   * - ``top_vc0_stall_vc1_flow``
     - VC1 writes keep flowing while VC0 P credits of the egress are zero.
     - S4
   * - ``top_fill_credits``, ``top_fill_credits_full``
     - P credit alone climbs to its 48/752 ceiling on every port of a leaf.
       Then all six classes of every port of the leaf are sent at once
       with every egress held, and nothing may be lost. Every class is
       between its minimum and ceiling after the drain.
     - R11, C5
   * - ``top_nullify_credits``
     - Writes with a length fault nullified at the egress, whose P credits
       must not leak.
     - S3
   * - ``top_cas128_first``
     - A 128-bit CAS as the first NP after a link-up.
     - S6
   * - ``top_link_cycle``
     - A link taken down and up with traffic stored for it.
     - S5
   * - ``top_cfg_cpl_starved``
     - Configuration and UR completions while every Cpl credit of port 0
       is outstanding.
     - R5
   * - ``top_bcast``
     - Broadcasts from port 0 followed at once by writes from port 0.
     - R4
   * - ``top_bcast_vc1_held``
     - A broadcast whose copy to the one port that maps its TC to VC1 is
       held by zero VC1 P credit, while writes from port 0 reuse the
       buffer. The held copy must keep its own payload.
     - C2
   * - ``top_bcast_vc_off``
     - Broadcasts on TCs that one port maps to its disabled VC1. The copy
       for that port goes on VC0, so it waits for VC0 posted credit with a
       TC0 write, while writes and reads on those TCs routed to the port
       have no route.
     -
   * - ``top_window_rewrite_reads``, ``top_window_rewrite_reads_full``
     - A window moved while reads through it are outstanding.
     -
   * - ``top_mse_bme_toggle``
     - Memory Space Enable and Bus Master Enable of random ports, port 0
       included, toggled 24 times with reads and writes in flight.
     -
   * - ``top_tc_vc_map``
     - Traffic of every TC before and after the TC-to-VC map changes.
     -
   * - ``top_cfg_space``
     - Reset values, writes and read-back of every register of three
       functions.
     -
   * - ``top_hdr_vectors``
     - Header decode, routing and UR completions against the vectors.
     -
   * - ``top_malformed``
     - Each malformed-TLP rule drops the TLP and logs its header.
     -
   * - ``top_poisoned``
     - Poisoned TLPs are forwarded and counted.
     -
   * - ``top_ur_msi_under_load``
     - UR completions and MSI writes while other traffic runs.
     - R5
   * - ``top_contain_mid_tlp``
     - Containment in the middle of a received 512-byte write, traffic
       to the contained port, release and traffic both ways.
     - R3
   * - ``top_contain_reads_out``, ``top_contain_reads_out_full``
     - Containment with reads outstanding in both directions.
     -
   * - ``top_reserved_type``
     - A TLP with a reserved Fmt and Type contains its port. After a link
       retrain and the release, more than one advertisement of traffic
       runs through the port.
     -
   * - ``top_pme_gather``
     - PME_Turn_Off to every port, then PME_TO_Ack from every port in
       random order with one link lost halfway. Exactly one PME_TO_Ack
       must leave port 0, after the last one due.
     -
   * - ``top_intx_collapse``
     - Two ports four devices apart assert and deassert the same INTx
       lines in random order.
     -
   * - ``top_intx_contained``, ``top_intx_contained_full``
     - A contained port discards Deassert_INTx, so its wire keeps the
       upstream line asserted and another port's INTx on that line sends
       nothing. The line falls with a Deassert sent after the release, or
       with a link-down of the contained port.
     -
   * - ``top_vc1_enable_np_ceiling``, ``top_vc1_enable_np_ceiling_full``
     - VC1 enabled while the VC0 NP class of a port holds its seven-header
       ceiling. VC1 must step to its minimum without VC0 traffic, and both
       VCs carry traffic afterwards.
     -
   * - ``top_link_down_mid_tlp``, ``top_link_down_mid_tlp_full``
     - A link taken down in the middle of a received 512-byte write,
       traffic on the same path, then more than one advertisement through
       the port.
     - R3
   * - ``top_reset_mid_traffic``, ``top_reset_mid_traffic_full``
     - Reset with traffic in flight and beats offered during reset, then a
       configuration read in the first cycle after reset.
     -
   * - ``top_reset_first_cycle``, ``top_reset_first_cycle_full``
     - Reset alone, then a configuration read and a write from every port
       in the first cycle after it.
     -
   * - ``top_ord_atomic_mix_seed57``, ``top_ord_atomic_mix_seed57_full``
     - ``top_ord_atomic_mix`` at seed 57, where the VC0 NP class of a port
       once held two CAS and got no top-up.
     -
   * - ``top_p2p_redirect``, ``top_p2p_redirect_full``
     - A peer-to-peer write and a one-DW read with P2P Request Redirect
       Enable on the requester's port and P2P Completion Redirect Enable on
       the completer's port in all four combinations. The test counts the
       TLPs that reach port 0. Then a stream of 48 writes runs while
       request redirect is switched on, and every write looked up after the
       first redirected one must reach port 0.
     -
   * - ``top_src_valid``, ``top_src_valid_full``
     - Source Validation Enable on one downstream port. A write and a read
       whose requester bus lies just below the secondary and just above the
       subordinate bus number are dropped and logged as kind 5, and the
       read is completed with UR by that port, while other ports carry
       traffic. Requests from inside the range still pass, other ports log
       nothing, and with validation off the same requester is forwarded.
     -
   * - ``top_vc_weights``, ``top_vc_weights_full``
     - Two sources per VC saturate one egress with 256-byte writes on TC0
       and TC4. Over a 4,000-cycle window after 1,500 cycles of warm-up,
       VC0 must carry 75% of the bytes with VC weights 3:1 and 50% with
       1:1, within 5 points. With weights 1:3 and no VC1 traffic, VC1 must
       send nothing and VC0 must reach at least 90% of the rate of both
       VCs in the 3:1 window.
     -
   * - ``top_contained_np_injection``, ``top_contained_np_injection_full``
     - Reads from every other port wait at a port with no NP header credit,
       whose own ingress is full of writes and reads to a port whose
       partner holds P and NP credits. The port's partner then holds every
       class and the port is contained. Every held read must come back as
       a UR completion from the contained port within 3,000 cycles, before
       any of those credits return.
     -
   * - ``top_bcast_cfg_wait``, ``top_bcast_cfg_wait_full``
     - Six rounds of broadcasts interleaved with configuration reads of
       downstream functions while port 0's Cpl credits are held, so that
       configuration requests wait for the configuration unit while a
       broadcast is walked. Every round must drain after the release.
     -
   * - ``top_ecr_port0_hold``, ``top_ecr_port0_hold_full``
     - Every downstream port writes 256 bytes on VC1 to a port of the next
       leaf every 40 cycles. Then every downstream port also sends eight
       512-byte writes to port 0 while port 0's partner holds P credits,
       far fewer than the ingress storage holds. The traffic between the
       other ports must keep 90% of its rate before the hold, both measured
       over 2,000 cycles. All writes must drain after the release.
     - E1
   * - ``top_ecr_mixed_sizes``, ``top_ecr_mixed_sizes_full``
     - One egress receives a one-DW write and then 512-byte or one-DW
       writes from every other port, in six rounds, and all must drain.
     - E1
   * - ``top_ecr_cut_short``, ``top_ecr_cut_short_full``
     - A link taken down three times inside a 512-byte write and 24
       512-byte writes ended early by a length fault, all to one egress.
       Then 120 512-byte writes from three ports to that egress must drain
       at no less than half its link rate.
     - E2
   * - ``top_ecr_np_zero``, ``top_ecr_np_zero_full``
     - NP header credits of one egress at zero on both VCs with reads from
       every other port held there, while 512-byte writes and 512-byte
       completions reach it on both VCs below its link rate. No NP may
       leave and the age bound applies.
     - E3
   * - ``top_linkup_ur_held``, ``top_linkup_ur_held_full``
     - A downstream port sends reads to its own window, which the switch
       answers with UR, while its partner holds the Cpl credits of VC0 at
       zero, until the switch refuses further reads. The link is then taken
       down for one cycle and, in a second round, for 400 cycles, and
       before that once for each length with nothing held. In every
       link-up a write from a port of another leaf enters in the first
       cycle of the link-up and must be delivered. Every link comes up at
       the same phase of the 16-cycle top-up rounds. The limits must step
       exactly to the minimum. After the one-cycle link-down they must read
       zero in the cycle the link comes up and in the next one. After the
       400-cycle link-down they must step no later than after the same
       link-down with nothing held, because the held completions are gone
       by then (Interface, Link down and link up). The Interface document
       bounds the step only from the injection of the completion offered
       at the link-down, which the ports do not show, so the test waits at
       most 1,000 cycles for it, a limit of its own. No dropped UR
       completion may leave on the new link, whose partner then returns Cpl
       credits for 16 completions. Writes and reads among the other ports
       run throughout and must all arrive in order.
     -
   * - ``top_ecr_cpl_held_writes``, ``top_ecr_cpl_held_writes_full``
     - The partner of the last port stops returning VC0 Cpl credits. Ports
       1, PPL, 2 PPL and 2 PPL + 1 each send 12 completions of 128 DW to it
       in rounds, and 600 cycles later eight 128-DW writes each. The writes
       must leave within 6,000 cycles while completions still wait, and the
       posted bound applies. Everything must drain after the credits
       return.
     - E1
   * - ``top_ecr_cpl_held_two_vcs``, ``top_ecr_cpl_data_held_two_vcs`` and
       their ``_full`` lines
     - As ``top_ecr_cpl_held_writes`` with VC1 enabled on every port and
       TC4 to TC7 mapped to it. The partner of the last port returns no Cpl
       credits of either VC, or in the ``data_held`` lines no Cpl data
       credits while it returns the header credits. Each of the 12 rounds
       sends a 128-DW completion on TC0 and one on TC5, and the writes
       follow 800 cycles later on TC0. Every write must leave while
       completions of both VCs still wait, equal to the model's prediction
       and in the order its port sent it, and the progress count of each
       must stay within the posted bound. All 96 completions must be
       delivered after the credits return.
     -
   * - ``top_ecr_small_window_cpl_stall``,
       ``top_ecr_small_window_cpl_data_stall`` and their ``_full`` lines
     - As ``top_ecr_cpl_held_two_vcs``, but the partner of the last port
       offers 16 headers and 256 data credits for VC0 P and 32 and 512 for
       every other class, from a link-down and link-up after enumeration.
       It returns the credits of each TLP 2 to 40 cycles after the TLP,
       until it holds the Cpl credits of both VCs, or in the ``data_stall``
       line only their data credits. Every TC0 write must leave while
       completions of both VCs wait, in order, equal to the prediction and
       within the posted bound. No VC may deliver more completions while
       held than its 512 data credits cover, and all 96 must be delivered
       after the credits return.
     -
   * - ``top_ecr_window4_cpl_stall``, ``top_ecr_window1_cpl_stall`` and
       their ``_full`` lines
     - As ``top_ecr_small_window_cpl_stall`` with a VC0 P window of 4
       headers and 64 data credits, or of 1 header and 32 data credits.
     -
   * - ``top_ecr_small_window_p_stall``,
       ``top_ecr_small_window_p_data_stall`` and their ``_full`` lines
     - The partner of ``top_ecr_small_window_cpl_stall``, with the window
       of 16 headers and 256 data credits on VC1 P instead, returns every
       credit except those of VC0 P, or in the ``data_stall`` line except
       VC0 P data credits. The four ports each send 12 writes of 128 DW on
       TC0, of which the initial credit lets 16 leave, and 800 cycles later
       8 writes of 128 DW on TC5. Every TC5 write must leave while the TC0
       writes wait, in order, equal to the prediction and within the posted
       bound, and all 48 TC0 writes must be delivered after the credits
       return.
     -
   * - ``top_ecr_vc1_window4_p_stall``, ``top_ecr_vc1_window1_p_stall``
       and their ``_full`` lines
     - As ``top_ecr_small_window_p_stall`` with a VC1 P window of 4 headers
       and 64 data credits, or of 1 header and 32 data credits.
     -
   * - ``top_vc_weights_remote_2_0``, ``top_vc_weights_remote_3_1`` and
       their ``_full`` lines
     - As ``top_vc_weights`` at the last port with weight fields 2,0 or
       3,1, with VC0 on TC0 and VC1 on TC5, in three windows. In the first,
       VC0 is fed from ports 0 and 1 and VC1 from ports PPL and PPL + 1, so
       both VCs come from other leaves. In the second, VC0 is fed from the
       port beside the egress port alone, on the egress leaf, and VC1 as
       before. In the third, VC1 is fed from that port alone and VC0 from
       ports 0 and 1. In each window VC0 must carry 75.0% or 66.7% of the
       bytes, within 5 points, at no less than 95% of the link rate.
     -
   * - ``top_vc_weights_remote_light``, ``top_vc_weights_remote_light_full``
     - Weight fields 2,0 at the last port. Port 1 offers one 256-byte VC0
       write every 30 cycles, about a third of the link, and ports PPL and
       PPL + 1 keep VC1 writes on TC5 waiting at the link rate. Over a
       4,000-cycle window after 1,500 cycles of warm-up, VC0 must carry
       every byte offered in the window, less at most two TLPs for the
       window's ends, at no less than 95% of the link rate.
     -
   * - ``top_vc_weights_remote_idle``, ``top_vc_weights_remote_idle_full``
     - Weight fields 0,15 at the last port, with VC0 writes kept waiting at
       ports 0 and 1 and no VC1 traffic. Over the same window VC1 must send
       nothing and the link must be used at no less than 95%.
     -
   * - ``top_ecr_held_wait``, ``top_ecr_held_wait_full``
     - The partner of the last port stops returning VC0 NP credits. Ports 1,
       PPL and PPL + 1 each send 16 rounds of a read, a write of 1 to 64 DW
       and a completion of 4 DW to it, and port 0 sends 16 writes. Every
       write and completion must leave. The port is then contained, and
       every read still held for it must come back as UR or leave. After
       the release, with the NP credits returned, and again after a
       1,500-cycle link-down, four more rounds must drain.
     -
   * - ``top_ur_link_stamp``, ``top_ur_link_stamp_full``
     - Port 2 receives a one-beat I/O read, which the switch answers with
       UR, and its link falls d cycles after the read's beat for n cycles,
       for 19 pairs of d and n from 1/1 to 20/20, one of them a 100-cycle
       link-down. The UR completion may leave on the old link or be
       dropped, but never leave on the new one. The limits must step after
       each link-up, and writes and reads through the port must then drain.
     -
   * - ``top_ur_kind6_stamp``, ``top_ur_kind6_stamp_full``
     - The partner of the last port (the egress) holds 16 VC0 NP credits
       and returns none. Port 2 sends 20 one-DW reads to it, so four wait,
       and 600 cycles later port 1 sends four one-DW reads with tags 0 to 3,
       which wait behind them. 300 cycles later the link of port 1 goes
       down for four cycles. 100 cycles after its limits step, the link of
       the egress goes down for 200 cycles, and its partner then returns
       its credits. Port 2 must receive a kind 6 UR completion with the
       egress port's Completer ID for each of its four waiting reads. Port 1
       must receive no UR completion, because its reads arrived before its
       own link-down.
     -
   * - ``top_ur_kind6_stamp_egress_first``,
       ``top_ur_kind6_stamp_egress_first_full``
     - The egress partner advertises no NP credit. In each round a
       requester (port 1, then the port beside the egress on its leaf)
       sends four one-DW reads and port 2 sends two, all of which wait, and
       the egress link goes down for 200 cycles. A first round for each
       requester has no other link-down and times the first UR completion
       out of the requester (the arrival), and all six completions must
       arrive. In ten further rounds the link of the requester goes down
       for four cycles, 1, 2 or half the arrival cycles after the egress
       link-down, to find the UR completion still queued at the egress.
       Gaps of 24 to 4 cycles short of the arrival aim at the completion on
       its way through the fabric, and the arrival itself at the
       requester's transmit side. At 40 and 300 cycles past the arrival the
       requester's partner holds its Cpl credits at zero, so the completion
       is staged at the requester when its link goes down. A UR completion
       may leave the requester before its link-down, but none after it,
       while the new link has Cpl credits for eight. Port 2 must receive
       both of its kind 6 UR completions in every round.
     -
   * - ``top_cfg_ur_stamp``, ``top_cfg_ur_stamp_full``
     - Port 0 sends configuration requests that reach no function (Type 0
       with a nonzero Function Number, or Type 1 to port 0's secondary bus
       naming no port's device or a nonzero function), which the switch
       answers with UR. A first request with no link-down times its
       completion out of port 0 (the arrival). In 15 rounds the link of
       port 0 then falls 1 to 16 cycles, half the arrival, or 12 to 0
       cycles short of the arrival after a request's beat, for 1 to 100
       cycles. The request then meets the link-down before it can reach the
       configuration unit (Architecture, Pipelines and latency), or its
       completion meets it on the way to port 0 or at port 0's transmit
       side. In five rounds the partner of port 0 holds its Cpl credits at
       zero while 4 or 48 requests are sent, so the completions wait staged
       at port 0 or behind those that are, and the link falls 600 cycles
       after the first beat for 1, 4 or 40 cycles. The new link gets Cpl
       credits for 16 completions. No UR completion of a request that
       entered before the link-down may leave on the new link, and a UR
       configuration read and a read of port 1 sent after the link-up must
       complete.
     -
   * - ``top_reserved_fmt``
     - At port 0 and then at port PPL + 1, each with VC0 NP at its ceiling,
       a TLP with Fmt 101, 110 or 111 and Type 00000 must leave every limit
       unchanged and be logged as kind 8 with its header. Port PPL + 1 must
       be contained by each, and after a link cycle and the release traffic
       must run through it. One prefix (Fmt 100) ahead of a one-DW read at
       port 0 must return its NP header and be logged as malformed.
     -
   * - ``top_reset_repeat``, ``top_reset_repeat_power2``,
       ``top_reset_repeat_power3``, ``top_reset_repeat_power4``,
       ``top_reset_repeat_full``
     - Random TLPs of every kind at 40% of each link for 800 cycles, with
       configuration reads and broadcasts from port 0 and device models of
       fixed latency, are sent twice, each time after a reset and
       enumeration and at the same cycles after the reset. Both runs must
       deliver the same TLPs in the same order at every port, at the same
       cycles, and show the same limits in every cycle. The inputs may
       differ only after a delivery or a limit has differed. The
       ``power`` lines start from the power-up states of
       ``+verilator+seed+2``, ``+verilator+seed+3`` and
       ``+verilator+seed+4``.
     -
   * - ``top_sb_swap_check``
     - The scoreboard alone, without the switch: a write, a smaller write
       and a twin of the first with equal address and payload, delivered
       in order, with the numbered twin first, and with an unnumbered twin
       first. It must report nothing, three A2a passes, and one ambiguous
       match. Then 64 such triples run through the switch.
     -
   * - ``top_sb_progress_check``
     - The scoreboard alone, without the switch, stepped for 2,560 cycles.
       It must flag a write once when its egress idles with P credits, when
       seven older writes of its port wait at a held egress, and, on the
       older write only, when an older write of its stream is pending. It
       must flag nothing when the egress idles without P credits, when the
       egress idles one cycle in eight while another port's writes leave
       there, and when eight older writes of its port wait at a held
       egress.
     -
   * - ``top_sb_stress_open_check``
     - The scoreboard alone, without the switch, on the start rule of the
       ``top_stress`` count, in ten variants of a completion or write and
       the older TLPs in the switch. The count must stay closed behind an
       older write of its stream (also for a completion with IDO and
       another requester ID), behind eight older completions of its port
       and VC to another egress, and, for a completion and for an RO write
       of port 0, behind a broadcast with no copy to its egress. It must
       open once the last of them has left (the first of the eight
       completions), and open at once for a completion alone, an RO
       completion behind a write of its stream, a completion behind a
       write of its port to another egress, and behind seven older
       completions or eight older writes of its port and VC.
     -
   * - ``top_ecr_spend_race``
     - Every other port sends bursts of 2 to 12 TC0 TLPs to port PPL + 1
       for 50,000 cycles, with gaps of up to 30 cycles or of 240 to 560
       cycles. Most are single-cell writes, reads and completions, and the
       rest writes and completions of 2 to 4 cells and writes of 9 to 17.
       One port of each leaf also sends a 1-DW write, read and completion on
       TC5 every 500 to 530 cycles, so that requests meet the release of
       their balance. The partner offers 8 headers and 64 data credits for P
       and Cpl and returns them 2 to 40 cycles after each TLP. Everything
       must drain within the posted bound, and the probe must count at least
       300 entries spent back to back, 250 spent at a grant, 50 given back
       after a spend, 5 requests at a release and 300 grants while the link
       frees staging.
     -
   * - ``top_ecr_spend_race_full``
     - At full size, the first two ports of every leaf send bursts of 1 to
       6 TC0 TLPs to port PPL + 1 every 40 to 160 cycles for 14,000 cycles.
       Of the TLPs 60% are writes, 20% reads and 20% completions, and their
       length is 1 to 4 DW (70%), 9 to 24 DW (20%) or 64 to 128 DW (10%).
       Ports 1, PPL, 2 PPL and 3 PPL also send a 1-DW write, read and
       completion on TC5 every 500 to 530 cycles. The partner offers VC0 P
       and VC0 Cpl 8 headers and 64 data credits and returns every TLP's
       credits 2 to 40 cycles after it. Every posted TLP must leave within
       the posted bound, some TC5 traffic must reach the port on VC1, and
       everything must drain.
     -
   * - ``top_ord_stream_planes``
     - Ports 1 and 3 PPL + 1 send 64 runs of 24 to 40 single-cell TLPs to
       port 2 PPL + 1 at line rate: plain, RO and IDO writes of two
       requesters, reads, and completions of two transactions with RO on
       half of them. The other ports of their leaves send 512-byte writes to
       the egress leaf, so that the planes differ in depth. Every fourth run
       is on TC5. The ordering checker must find no forbidden pass, and the
       probe must count at least 600 grants of one stream in consecutive
       cycles and 120 of them on another plane than the grant before.
     - R1
   * - ``top_rdp_queue_full``
     - Port 1 sends 6,000 single-cell writes, a twentieth of them reads,
       at line rate to ports 0, PPL + 1, 2 PPL and 3 PPL + 1 in turn, while
       three ports of other leaves send 512-byte writes to each of them. The
       read port's queue must be full in at least 600 cycles in which it
       reads the buffer, and the writes must arrive in order.
     -
   * - ``top_ecr_converge_small_window``
     - Every other port sends 24 rounds of eight mixed TLPs (small and
       large writes, reads, small and large completions, on TC0 and TC5)
       to the last port at once. Its partner offers 4 headers and 64 data
       credits for P and Cpl and 2 and 8 for NP on both VCs, returned 2 to
       40 cycles after each TLP, and in every fourth round holds VC0 Cpl for
       600 cycles or VC1 NP for 1,000. No TLP may overrun the partner's
       credit, everything must drain, and the lender must have 48 cells or
       more lent with asks of two leaves waiting in at least 1,000 cycles.
     - E1
   * - ``top_perf_uniform``
     - Egress utilization with uniform random destinations and 256-byte
       writes, target at least 92%.
     - R8, R9, C4
   * - ``top_perf_perm``
     - Egress utilization with every port sending to the same index on the
       next leaf, target at least 85%.
     - C4
   * - ``top_perf_latency``
     - Zero-load latency across leaves, target at most 36 cycles.
     -

The corner cases of the requirements run at both sizes: a non-RO write
after RO writes (``top_ord_ro_burst``), one read answered by many
completions (``top_ord_multi_cpl``), egress NP header credits at zero
(``top_np_credit_zero``), IDO writes from two requesters
(``top_ido_two_req``), a window rewritten or containment triggered with
reads outstanding (``top_window_rewrite_reads``,
``top_contain_reads_out``), reset in mid-traffic with an access in the first
cycle after it (``top_reset_mid_traffic``, ``top_reset_first_cycle``) and a
link down in mid-TLP (``top_link_down_mid_tlp``). Rows R10, R12 and C3 are
checked by unit benches and ``make pnr``, as the Design review document
gives.

Mutants
-------

The rows below are deliberate test bugs: one-line RTL mutants, each applied
to a copy of the RTL and never to the design. A script drew them over
candidate lines of all units, and each row names the test that must catch
it. ``make mutants`` checks the table and then runs every row against its
test, also the rows noted equivalent or waived. It prints the number of rows
killed, equivalent, waived and surviving, and closes with
``N passed, N failed``, in which killed, equivalent and waived rows pass
and a survivor listed as a known issue counts as neither. A
build error or a wall-clock time-out does not count as a kill, and the
testbench's cycle watchdog does. Rows are only ever added, so the numbering
has gaps. The table itself is ``dv/mutants.tsv``, with the old and new text
of every row.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Rows
   * - killed
     - M01, M05, M07, M09, M10, M18, M19, M20, M21, M24, M25, M26, M27,
       M28, M29, M33, M35, M36, M37, M38, M41, M42, M46
   * - equivalent, proved by ``scripts/mutants.py equiv``
     - M22, M32, M39, M44, M47
   * - waived, with the reason in the table
     - M14 (its proof on the current RTL is undecided), M45
   * - survived, listed as known issues
     - none
   * - left the table because a rework removed their line
     - M03, M04, M06, M08, M12, M23, M30, M31, M34, M40, M43
   * - dropped because they do not build
     - M02, M11, M13, M15, M16, M17

Each testbench is first built from the unchanged RTL, and a row counts only
if its test passes there. The mutant copies start from that build's objects.
A row whose line no longer holds its old text, whose test is missing or
fails without the mutant, or whose mutant does not build fails
``make mutants`` and is never excused by the known-issues list. A row noted
equivalent that its test kills, a row noted equivalent without a proof run
in ``dv/formal/equiv/runs.txt``, and more than two waived rows also fail.
A survivor needs a new test or a proof of equivalence, and until then it is
in the known-issues list, so it does not fail ``make mutants``. The proofs
are not run again by ``make mutants``, because the longest takes 90 minutes.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

Four rows left the table while they survived: M23, M30, M31 and M34. Two of
them came back with their original fault as new rows. M46 puts the cast of
M23 on the line that now adds lane 0's credit into the credit exported to
plane selection, and M47 puts the reset value of M34 on the walker's
first-cell flag, which took over from the start flag of M34. M30 and M31
did not come back, because no line does their job any more. M30 changed the
lane that the lane credit grant named when it granted nothing, which eqy
had proved equivalent, and the grant is now one-hot with no such default. M31 ran the leaf's loop over read-port
reservations one port too far, and the leaf no longer takes reservations.
M03, M04, M06, M08 and M12 were killed by their tests before a rework
removed their lines. The six rows that do not build wrote a comparison in
place of a nonblocking assignment.

No row was redrawn in place and no fault was rewritten. Rows followed their
lines through reworks, and four rows were given another test: M07
(``route_directed_ppl2``), M25 (``rx_directed``), M27 (``leaf_contend_p8``
and later ``leaf_fair_p8``) and M45 (``rx_credit``). M46 survived M23's
test ``leaf_random_p8_s1`` while a tx lane held up to 40 credits, because
the mutated cast then kept six bits. A lane now holds at most four credits,
so the cast keeps two bits and drops a lane that holds all four, and
``leaf_random_p8_s1`` kills the row when it compares the exported credit
with its own count after the drain. M47 survived ``ordq_random_p8_s1`` and is proved
equivalent. Rows M31 to M45
were drawn to bring the table back to 30 rows after rows that did not build
or whose line was gone had left it.

When the RTL moves, ``python3 scripts/mutants.py sync --base <rev>`` follows
each row to its new line. A row whose line is gone stays in the table and
fails sync and ``scripts/mutants.py check``, until its fault is put by hand
on the line that now does the same job.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A survivor that changes nothing the design can observe is proved
equivalent with ``python3 scripts/mutants.py equiv <id>``. The script
applies the row to one copy of the RTL, keeps a second copy unchanged and
compares the two at the module and parameters that
``dv/formal/equiv/runs.txt`` gives for the row. These are the parameters
of the bench that runs the row's test. The signal that the mutated line
assigns is left unmatched, so it is proved through the logic that reads
it. A row is equivalent only when the tool reports every point proved. A
run that fails, is stopped or ends undecided proves nothing.

Two engines are used. eqy splits the module at the signals whose names
match in both copies and proves each partition. It starts the copies from
one state and does not use the reset. Where eqy makes more partitions than
it can finish, the yosys engine elaborates each copy alone, maps memories
to flip-flops, ties undefined bits to zero and folds constants. It then
matches the copies by name with ``equiv_make`` and proves every matched
signal with ``equiv_simple`` from its input cone over two cycles, taking the
other matched signals as equal. Undefined bits are tied to zero because
two-state simulation reads zero past the end of a vector. Left undefined,
constant folding can resolve such a read whichever way hides the fault, and
M01, which its test kills, is then proved equal. With the bits tied to zero,
M01 fails at ``pop[2]`` as it should.

The yosys engine then checks what the single points leave out. Yosys's
``sat`` builds a miter of the two copies, gives every register that the
copies hold apart one value on both in the first cycle, and proves that no
matched signal differs in the first two cycles, with every input free. A
point that ``equiv_simple`` cannot prove goes into a second miter, and
``sat -tempinduct`` proves it by temporal induction, base case and
induction step, from one state. The reset is an input like any other, so a
reset in any cycle is covered. This is how a mutant of a reset value is
proved: the two copies differ in one register after a reset, and the
induction shows that no matched signal reads the difference. A killed row
run through this path must fail. M21 and M25, which their tests kill, fail
the base case of their induction.

A row of ``dv/formal/equiv/runs.txt`` can also name submodules to cut out
(``blackbox=`` followed by module names, or ``--blackbox`` on the command
line). Every instance of such a module is removed from both copies alike.
Its outputs become inputs that the two copies share, and its inputs become
outputs that must match. When the mutated line lies outside the cut
modules, this proves the whole unit, because the cut instances are the same
circuit in both copies and see the same inputs in every cycle. The proof
then holds whatever the cut modules contain, so a change inside them does
not call for a new run.

.. list-table:: Equivalence proofs (``scripts/mutants.py equiv``)
   :header-rows: 1
   :widths: 7 31 8 20 34

   * - Row
     - Module and parameters
     - Engine
     - Result
     - Reason
   * - M14
     - ``bpsw_plsel``, LEAF_ID=1, PORTS_PER_LEAF=8, NUM_PLANES=8, with
       ``bpsw_plsel_ackq``, ``bpsw_plsel_ecr``, ``bpsw_plsel_rule`` and
       ``bpsw_plsel_stream`` cut out
     - yosys
     - Undecided on the current RTL, so the row is waived. 1,184 of 10,878
       points were proved in the first 6 minutes, and the next point then
       ran for about an hour on a machine at a load of 30 to 58 until the
       run was stopped. A run with the eqy engine proved 11,637 of 14,667
       partitions, and three partitions of the plane occupancy's
       next-state logic then ran undecided for about 40 minutes until the
       run was stopped. A later eqy run with one job, at a load of about 40, proved 300
       partitions in 4 minutes, and partition ``crd_ok.2`` then ran
       undecided for 9 minutes until the run was stopped. An earlier proof of the whole
       unit (19,621 points) passed on the plane selection before egress
       credit and the plane occupancy, before the first-cycle check was
       added.
     - The extra pass reads the ack slot past the last one. Its valid bit
       reads as zero, or as X in four-state simulation, which an ``if``
       does not take, so the pass adds nothing to the depth estimate. No
       unit test can kill it. A small model of the loop, built by Verilator
       with the bench's options, with and without loop unrolling, read the
       slot past the last one as zero in every cycle of six runs with
       random reset seeds.
   * - M22
     - ``bpsw_rx_credit``
     - eqy
     - 812 partitions proved in 3 minutes
     - The UR share is four bits wide, and both casts keep all four.
   * - M32
     - ``bpsw_tx``, PORT_ID=5
     - yosys
     - 29,957 points and the first two cycles proved in 6 minutes
     - ``contained_r`` is reloaded from the configuration one cycle after
       reset, and until then ``link_up_r`` is low, which sets the drain
       flag in both copies. No other logic reads ``contained_r``.
   * - M39
     - ``bpsw_plsel_stream``
     - eqy
     - 158 partitions proved in 5 minutes
     - The compare is followed by a subtraction that gives zero either way.
   * - M44
     - ``bpsw_ordq_sched``, PORT_ID=5, PORTS_PER_LEAF=8
     - yosys
     - 17,187 points and the first two cycles proved in 5 minutes
     - The extra pass writes only past the end of ``p_stream_r``, and the
       frontend drops it.
   * - M47
     - ``bpsw_ordq_rdp``, PORT_ID=5, PORTS_PER_LEAF=8, NUM_PLANES=8
     - yosys
     - 3,266 points, one more by induction, and the first two cycles
       proved in 1 minute
     - The walker reads its first-cell flag only together with its
       configuration flag. A reset clears the configuration flag, and the
       next walk sets both, so the flag's reset value is never read.

Ordering models
---------------

``make model`` checks the two Murphi models of the Transaction ordering
document exhaustively with Rumur. It runs five models that must pass and
eleven copies with a deliberate fault, each of which must be caught with
the named error. All sixteen runs gave the expected outcome.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Run
     - Result
     - States
   * - ``ordering_msg``
     - passes
     - 1,581,209
   * - ``ordering_msg_all3``
     - passes
     - 276,412
   * - ``ordering_msg_one_plane``
     - passes
     - 81,809
   * - ``ordering_msg_local``
     - passes
     - 78,690
   * - ``plsel_pipe``
     - passes
     - 32,684
   * - ``fault_ahead_any_p``
     - caught (B2a/C2a)
     - 108,446
   * - ``fault_np_ignores_off_bound``
     - caught (B2a/C2a)
     - 24,506
   * - ``fault_local_start_by_ivc``
     - caught (B2a/C2a)
     - 635
   * - ``fault_ido_ignores_bound``
     - caught (A2a)
     - 1,263
   * - ``fault_tx_p_behind_np``
     - caught (posted and completions move while NP is stalled)
     - 15,709
   * - ``fault_duplicate_at_tx``
     - caught (nothing lost or duplicated)
     - 219
   * - ``fault_lost_bound_ack``
     - caught (counts match the TLPs in flight)
     - 358
   * - ``fault_no_flow_forward``
     - caught (flow dispatched on another plane while in flight)
     - 289
   * - ``fault_no_stream_forward``
     - caught (released before)
     - 166
   * - ``fault_same_cycle_bind``
     - caught (two dispatches bound one flow entry to two planes)
     - 133
   * - ``fault_rebind_pending``
     - caught (released before)
     - 170

Formal
------

``make formal`` runs four SymbiYosys tasks on ``bpsw_plsel`` with a harness
of two ports, two planes, one remote egress port, two flow entries, two
descriptors per port and at most two dispatches in flight. Acks may come at
any time after the grant, and P acks of one plane come back in dispatch
order. Local egress ports, local acks and the depth estimate are not in
the harness. The plane occupancy and its hold of a stream that
shares its plane are in the proved design, but no property of the harness
is about them. Its requests carry one cell each, and the harness grants
every ask of the egress port in full in the next cycle, without trimmed
grants or recalls, so egress credit also runs in the bounded tasks, but
no property is about it. The unbounded task cuts the outputs of the egress
credit module and leaves them free, which covers every answer the module
can give, because abc pdr did not converge in 1,800 s in one of four runs
with the module in. The harness keeps its own count of each class's
credit, and the idle probe below counts only when that count covers the
probe and no release of the egress port is on the way. Any status other than PASS fails the target, and so does a
missing tool or a task that runs past 1,800 s.

.. list-table::
   :header-rows: 1
   :widths: 12 20 46 22

   * - Task
     - Engine
     - Properties
     - Result
   * - ``prove``
     - abc pdr, unbounded, egress credit outputs free
     - a response exactly PS_LAT cycles after its request, with its
       descriptor; plane in range; ack request, flow tag and entry; one
       dispatch per flow entry per cycle
     - proved
   * - ``pins``
     - smtbmc, depth 14
     - a flow keeps its plane while dispatches of it are in flight; one
       bind per entry; every count back at zero after a drain, and a
       completion then takes the one plane with credit
     - no failure within 14 steps
   * - ``waits``
     - smtbmc, depth 14
     - an NP or Cpl that may not pass P is granted only after every earlier
       P of its stream is acknowledged; a plain P follows every P of its
       stream in flight
     - no failure within 14 steps
   * - ``reach``
     - smtbmc cover, depth 20
     - seven cover points, among them two ports sharing one flow entry
       (R6), and a plain P that keeps its plane while only the other plane
       has credit
     - all reached, the last (the idle probe, which first needs an ask
       and its grant) at step 16

The bounded tasks prove nothing beyond depth 14, because abc pdr did not
converge on them. The overflow limits of the ack and flow counts cannot be
reached in the harness. The same properties run as concurrent assertions
in Verilator on the harness with random stimulus and twelve slots, which
also reaches those limits (``formal_sva_pin_s1``, ``formal_sva_pin_s2``,
``formal_sva_pin_reset``). Each of these tests fails if a property's
trigger is never hit.

Coverage
--------

``make test`` builds every testbench except the full-size top level with
Verilator's line and user coverage and keeps one data file per test. The
full-size top level is built without coverage to shorten the longest build,
so the coverage figures come from the unit testbenches and the two-port top
level. ``make coverage`` merges them
over instances and tests and reports, per RTL file and in total, the lines
and branches hit, against 90% of each. RTL lines may be excluded only in
``dv/coverage_exclusions.txt``, one range per line with its reason. The
cover points are the ``cover property`` statements of the testbenches, and
every one of them must be hit.

The top-level cover points are in ``bpsw_tb_cover``. The testbench classes
count them from what the ports show and from their own transaction state,
never from RTL signals. A plane, a fabric lane or an internal VC cannot be
seen at the ports, so those points are written on the traffic in which the
rule or event must occur, as the table gives. Two TLPs "meet" when they have
one ingress port, egress port and TC and are both predicted and not yet
delivered. The earlier of the two is the one whose first beat entered
first.

.. list-table:: Top-level cover points
   :header-rows: 1
   :widths: 32 68

   * - Points
     - Hit when
   * - ``c_<entry>_kept``, 20 points from ``c_a2a_kept`` to ``c_d5b_kept``
     - Two TLPs meet in that entry of the ordering table and the earlier
       one leaves first.
   * - ``c_<entry>_passed``, 15 points
     - Two TLPs meet in an entry that lets the later one pass, and the
       later one leaves first. A2a, B2a, C2a, D2a and D5b have no such
       point, because the scoreboard fails that outcome.
   * - ``c_path_ro_p``, ``c_path_plain_p``, ``c_path_ido_p``,
       ``c_path_wait``, ``c_path_pass_p``
     - A TLP of that row of the plane selection table (a P with RO, a plain
       P, a P with IDO, an NP or Cpl without and with ``pass_p``) leaves a
       port of another leaf, after it entered while a P of its stream was
       still in the switch.
   * - ``c_path_local``
     - The same for an NP or Cpl without ``pass_p`` to a port of its own
       leaf.
   * - ``c_rebind_idle_stream``
     - A P without RO or IDO to another leaf leaves after it entered a
       stream that had carried P before and had none in the switch, which
       is when plane selection may rebind.
   * - ``c_flow_collision``
     - A completion to another leaf leaves after it entered while a
       completion of another transaction from the same leaf, with the same
       ``flow_hash``, was pending.
   * - ``c_gap_vc0_p`` to ``c_gap_vc1_cpl``, 6 points
     - ``o_tx_valid`` is low between the first and last beat of a TLP of
       that egress VC and class, which is how an internal VC stalled in mid
       TLP shows at the port.
   * - ``c_back_to_back_p``, ``c_back_to_back_np``, ``c_back_to_back_cpl``
     - Two multi-beat TLPs of one egress VC and class from different
       ingress ports leave back to back, the second starting in the cycle
       after the first ends. This is the traffic that fills both tx lanes
       of a class. Which lane carried a cell is not visible.
   * - ``c_nullify_length``, ``c_nullify_contain``, ``c_nullify_link_down``
     - A TLP leaves nullified because of a length fault, the containment of
       its ingress port, or a link-down of its ingress port.
   * - ``c_restart_stored``
     - A link goes down while TLPs received on it, or the one it is
       receiving, are still in the switch.
   * - ``c_gen_cfg_read``, ``c_gen_cfg_write``, ``c_gen_cfg_ur``,
       ``c_gen_ur``, ``c_gen_msi``, ``c_gen_assert_intx``,
       ``c_gen_deassert_intx``, ``c_gen_pme_to_ack``
     - A TLP of that kind, generated by the switch, leaves as predicted.
   * - ``c_reset_tlps_inside``, ``c_reset_open_tlp``
     - Reset is asserted while TLPs are in the switch, and while a port is
       in the middle of a received TLP.

Gate-level tests
----------------

``make netlist`` synthesizes ``bpsw_top`` at two ports per leaf and two
planes with the configuration of ``make synth``, keeping the module
hierarchy. It runs outside continuous integration and checks the netlist in
two ways.

The top-level testbench is built in Verilator around the netlist and runs
``top_smoke`` with the seed and arguments of its RTL run, from random flop
and RAM state. A parameterized shell in ``dv/gate`` takes the place of
``bpsw_top``, so you run the testbench unchanged. The performance probe is
left out, because it reads internal signals of the RTL. The standard cells
are simulated with the platform's Verilog models, and the three RAM macros
with behavioural models in ``dv/gate``. Like the behavioural RAM wrappers,
these models return the old row when a read and a write meet on one row.

The second check runs the netlist in Icarus Verilog, in which every flop
and RAM row starts unknown. Reset is held for 16 cycles with every input
known (links up, egress ready, partner credits infinite, no receive
traffic). In the first 2,000 cycles after reset the following
outputs must be known in every cycle:

* ``o_tx_valid``, ``o_tx_sop``, ``o_tx_eop`` and ``o_tx_nullify``
* ``o_tx_dw_cnt`` wherever ``o_tx_valid`` is not 0
* ``o_fc_hdr`` and ``o_fc_data``

The data outputs may stay unknown. The target fails if either check fails
or cannot run.

Continuous integration
----------------------

``.ci/run`` runs ``make lint``, ``make test``, ``make elab``,
``make coverage``, ``make formal`` and ``make mutants`` on a clean clone and
closes with one ``N passed, N failed`` line over the six targets. On a machine with
at least 8 cores and 20 GiB of available memory the targets run in three
chains side by side: test and then coverage, lint and then elab, and formal
and then mutants. ``make test`` runs the full-size build and its tests at
normal priority and its other builds and tests at nice 10, so that the
longest build starts its tests as early as possible. ``make lint`` and
``make elab`` also keep normal priority, because at nice 10 they waited
behind ``make test`` and set the length of the whole run. ``make mutants``
runs at nice 10. ``make formal`` keeps normal priority, because its proof
tasks need little processor time but have a wall-clock limit. On a smaller
machine the targets run in two chains.

Each target reports its wall-clock time and the processor time that it and
every process under it used. The summary adds up the processor time, which
divided by two is the shortest run that a 2-core machine can achieve, and
compares that with the 120-minute limit of the run. Its last line before the
pass and fail counts gives the wall-clock time and processor time of the
whole run and the number of cores.

The job counts of the runner, lint, elaboration, the proofs and the mutants
follow ``nproc``. Where ccache is installed (``.ci/run`` installs it), every
simulation build compiles through one object cache in the build folder
(``BPSW_CCACHE_DIR``, set by the Makefile). The Verilator runtime files,
which every build compiles with the same flags, are then compiled once for
each set of flags, and a build repeated in another folder takes every
object from the cache. The cache never changes an object, so a test's
result does not depend on it.

The runner starts the builds and tests with the longest expected run first.
It takes the expected times from an earlier run in its output folder, or
else from ``dv/test_durations.txt``, which
``python3 scripts/run_tests.py --save-durations`` rewrites after a run. A
test of a build with Verilator's ``--threads`` takes one run slot per
thread. A test may use 1,200 s of CPU time (``--timeout``), which load does
not stretch, and four times as long in wall-clock time. The proof tasks of
``make formal`` run side by side.

Most of the run is C++ compilation. The unit benches whose tests run for
seconds (the ``cfg``, ``fabric_p2``, ``leaf_p2``, ``leaf_p8``, ``rdp_p2``,
``route``, ``rx_smoke``, ``rxbuf`` and ``tx`` builds) are therefore compiled
without optimization (``-CFLAGS -O0`` on their build lines), which more than halves
their compile time while their tests run several times slower. The
full-size top level keeps module inlining, because the small top level
simulated markedly slower without it. No build uses ``--threads``, because
Verilator's threads wait for each other by spinning and run far slower than
one thread on a loaded machine.

Rules
-----

A check that cannot run fails. A missing tool, file or report section, a
line that does not parse, a crash, a time-out or an undecided proof counts
as a failure, never as a pass, a zero or a skip. A test that has passed
must keep passing. A new test that fails stays in the suite and is entered
in the known-issues list with its reason. A check that is skipped or waived
is written down with its reason.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Target
     - Result
     - Measured by
   * - Unit tests
     - The known-issues list names every unit test that fails.
     - ``make test``
   * - Top-level tests at two ports per leaf
     - The 112 lines of the ``top_small`` build, among them the 22
       ``top_stress`` lines. The known-issues list names every one that
       fails, with its first failing check.
     - ``make test``
   * - Top-level tests at full size
     - The 51 lines of the ``top_full`` build, among them the performance
       tests. The known-issues list names every one that fails or misses
       its target.
     - ``make test``
   * - Zero-load latency across leaves
     - 30 cycles, target at most 36
     - ``make test`` (``top_perf_latency``)
   * - Egress utilization, uniform random destinations
     - 61.4%, target at least 92%, missed
     - ``make test`` (``top_perf_uniform``)
   * - Egress utilization, permutation to the next leaf
     - 85.9%, target at least 85%
     - ``make test`` (``top_perf_perm``)
   * - Top-level cover points
     - 66 of 66 hit. ``c_b4_passed`` is hit by ``top_ord_b4_pass`` and
       ``top_ord_atomic_mix``, ``c_c2b_passed`` by
       ``top_ord_ro_atomic_pass`` and ``c_c5_kept`` by
       ``top_ord_cpl_then_atomic``.
     - ``make coverage`` (on the data of those tests)
   * - Line and branch coverage
     - 99.8% of RTL line points and 99.3% of branch points, target 90% each
     - ``make coverage``
   * - Ordering models
     - five models pass, eleven planted faults caught
     - ``make model``
   * - Mutants
     - 30 rows: 23 killed by their tests; M22, M32, M39, M44 and M47
       proved equivalent; M14 waived, because its proof on the current RTL
       is undecided; M45 waived, because it changes only which VC takes
       the odd header of the NP room, which the Interface document leaves
       free; none survives
     - ``make mutants``, ``scripts/mutants.py equiv``
   * - Formal proof
     - four tasks pass; pinning and waits bounded at depth 14
     - ``make formal``
   * - Storage
     - not yet counted from every unit's netlist. The units counted on the
       current RTL hold 423,626 bits, and with the earlier counts of the
       spine and tx and the buffer's macros the total is at least 5,271,434
       bits against the 5,242,880-bit target, missed
     - ``make synth``

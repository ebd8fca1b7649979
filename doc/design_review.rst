Design review
=============

The plan of the switch was reviewed before design work began, for faults
that can be shown with a concrete case: operations meeting on the same
state, full queues, and errors or resets in mid-operation, together with a
recount of the budgets. The plan was then fixed. A second review of the
design as refined for the RTL found rows S1 to S6. A third review, of the
change that lets read ports read before taking credit and replay refused
cells and that stores TLPs in two-cell units, found rows C1 to C5. A fourth
review, of egress credit lent by each tx to the leaves, two staging writes a
cycle with no front buffer, read-port lookahead and one buffer bank per
macro, found rows E1 to E5. A fifth review, of the hold of NP and Cpl by
the P window, the plane occupancy of plane selection and the egress credit
ask that covers two TLPs, found rows O1 and O2 and no fault in the plane
occupancy. A sixth review, of egress credit counted in whole TLPs and lent
only within the partner's credit, with the recall of unspent balances,
found rows W1 to W5, and the top-level tests of the changed design found
row W6.

Severity is critical for a fault that loses, duplicates or misorders a TLP,
hangs the switch or misses a stated target, and major for one that would
have failed a requirement under narrower conditions. The last column names
the tests or runs meant to check each row and the state of each in the
last run of ``make test``: "passes", "fails" (the test is then in the
known-issues list), or "not yet run". A row is checked only as far as its
passing entries go.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 30 23

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Acks counted per stream do not tell which P was acknowledged. An RO
       write W1 is sprayed to a busy plane, a non-RO write W2 waits for one
       ack, and a younger RO write W3 on an idle plane is acknowledged
       first. W2 is released and leaves ahead of W1. A read can pass a write
       the same way.
     - critical
     - Dispatch and ack counts per stream are kept for the bound plane only,
       where acks return in order, and RO and IDO P off the bound plane have
       in-flight counts that must reach zero. While an entry of the stream
       waits, no new P of the stream leaves the bound plane.
     - Murphi message model, ``make model`` (passes alone; ``ordering_msg`` ran past its five-minute limit on a loaded machine), ``top_ord_ro_burst`` (passes), ``top_random`` (passes), ``top_random_full`` (passes)
   * - R2
     - Arrival sequence numbers wrap. A write held by zero egress P credits
       stays queued while more than 128 TLPs to other ports pass, and a
       later read to the same egress then compares as older and leaves
       first.
     - critical
     - Sequence numbers only choose among eligible entries. Order between
       queues is kept by per-entry counts of P ahead, all and of the entry's
       own stream, which fall as those P leave. Tx keeps order the same way.
     - ``ordq_seq_wrap`` (passes), ``ordq_seq_wrap_p2`` (passes),
       ``top_seq_wrap`` (passes)
   * - R3
     - A link-down or containment in the middle of a cut-through write
       leaves the reader, a plane path and the egress tx waiting for cells
       that never come. TLPs discarded while contained never return their
       credits.
     - critical
     - Rx closes the open TLP at once with a synthetic end cell carrying
       nullify. A contained rx discards what it receives and still returns
       the credits.
     - ``top_link_down_mid_tlp`` (passes), ``top_contain_mid_tlp`` (passes)
   * - R4
     - A broadcast message's cells are freed after the first copy and
       reused, and later copies carry another TLP's data.
     - critical
     - Port 0 keeps one broadcast in progress in a side register and frees
       its cells after the last copy.
     - ``ordq_bcast_p8`` (passes), ``top_bcast`` (passes)
   * - R5
     - Switch-generated TLPs had no descriptors or cells of their own and
       were routed as if received from a link. A completion to the host was
       then taken for an unexpected completion.
     - critical
     - An injection reserve of two descriptors and two cells per port lies
       outside the advertised credits. Injected TLPs carry their egress
       port and skip routing.
     - ``top_cfg_cpl_starved`` (passes), ``top_ur_msi_under_load`` (passes)
   * - R6
     - Two ports bind one shared flow-table entry in the same cycle, both
       read an in-flight count of zero and choose different planes, and
       completions with one transaction ID are reordered.
     - major
     - One dispatch may touch a flow entry per cycle, and a pending update
       is forwarded to later reads.
     - ``plsel_flow_collision_p8`` (passes), pinning proof at two planes
       and two flows, ``make formal`` (passes, pinning bounded at depth 14),
       ``top_ord_flow_hash_collision`` (passes)
   * - R7
     - Credit was checked at selection but taken at the leaf several cycles
       later. A read port holds a read without credit, and posted traffic
       behind it waits for thousands of cycles.
     - major
     - First fixed by taking the whole TLP's credits when the path was
       picked. Replaced after C4 by one open packet per internal VC that
       reads before taking credit and reads a refused cell again, so a read
       without credit holds no other traffic.
     - ``top_np_credit_zero`` (passes), ``rdp_stall_p8`` (passes)
   * - R8
     - Downlink buffers are first-in first-out within a VC. Eight of them
       feeding eight tx ports saturate near 0.62 cells a cycle, which is the
       load of the uniform target.
     - critical
     - Two lanes into each tx port with a four-cell front buffer, and a depth
       estimate per plane and destination leaf.
     - ``top_perf_uniform`` (fails, 47.5% against 92%)
   * - R9
     - With cells in random banks, reader bank conflicts cap reads near 0.78
       cells a cycle, below the 0.8 that the uniform target needs.
     - critical
     - The cells of a TLP take consecutive banks where they can, and the
       receive interface delivers a TLP on consecutive cycles. As built,
       each port owns a group of banks (row S1), and a reader can meet only
       its own port's writer.
     - ``buf_linerate_ppl8`` (passes), ``top_perf_uniform`` (fails)
   * - R10
     - The credit loop of each internal hop was six cycles or more. A VC
       limited to five cells of a 10-cell buffer runs below line rate.
     - major
     - The credit loop of every hop is at most five cycles. A longer loop
       would be documented with its single-flow limit.
     - ``leaf_rate_p8`` (passes), ``spine_rate_p8`` (passes)
   * - R11
     - The per-port reservation could not back every advertised credit. The
       800 ns loop for 256-byte writes plus the credits of the other classes
       exceeded 128 KiB in two-cell units.
     - major
     - Storage is allocated in two-cell units shared between consecutive
       TLPs (row C5), and 506 cells per port back all six classes. The
       Interface document gives the sum.
     - ``top_fill_credits`` (passes), ``rx_credit`` (passes), ``rx_np_minimum`` (passes)
   * - R12
     - The leaf switch and the buffer are each over 85,000 cells, far more
       than the layout flow routes in its time and memory.
     - major
     - ``make pnr`` lays them out at reduced data width from the same
       configuration, and the README states the sizes.
     - ``make pnr`` (not yet run to completion)
   * - S1
     - With cells in strictly consecutive banks, a credited TLP can find no
       place when the free rows sit in a few banks, and it is lost.
     - critical
     - Each port owns a group of banks, and a cell may take any bank of
       its group with a free row.
     - ``buf_frag_ppl8`` (passes), ``buf_frag_ppl2`` (passes)
   * - S2
     - Two TLPs of one class arrive on the two tx lanes. Their partial cells
       fill the class's staging share, and each waits for a cell that the
       other holds.
     - critical
     - One staging cell per class is usable only by the oldest incomplete
       TLP of the class, given out through per-lane credits.
     - ``tx_case2`` (passes)
   * - S3
     - Every TLP that leaves nullified keeps the link credits it consumed,
       so the egress loses them for good and eventually stops.
     - critical
     - Tx gives the credits back on the nullified end beat. The Interface
       document states that a nullified TLP consumes no credits.
     - ``tx_random_s1`` (passes, the tx testbench checks the refund),
       ``top_nullify_credits`` (passes)
   * - S4
     - A VC0 write stalled in the middle of a TLP holds its read port, so
       VC1 and every other class of the same ingress port stop behind it.
     - major
     - A read port keeps one open packet per internal VC, and no class
       reserves the credits of a whole TLP (row C4).
     - ``top_vc0_stall_vc1_flow`` (passes)
   * - S5
     - When a link comes back up, the credit counters of both directions
       and the TLPs still stored from before the link-down are not
       accounted for, so the partner can be granted space that is in use.
     - critical
     - Both credit directions restart at the link-down. After the link-up
       the advertisement is held until the port's free cells and
       descriptors, counting stored TLPs, can back it.
     - ``rx_credit`` (passes, receive side), ``tx_drain`` (passes,
       transmit side), ``top_link_cycle`` (passes)
   * - S6
     - The minimum NP advertisement of one data credit cannot admit a
       128-bit CAS, which then never leaves its requester.
     - critical
     - NP keeps one header and two data credits in every enabled VC.
     - ``rx_credit`` (passes), ``top_cas128_first`` (passes)
   * - C1
     - A local write W and then a read R go from port 1 to port 2 on one
       leaf. Port 2's P lanes are busy, so the read port never reads W's
       start cell and reads R's instead. Tx 2 sees no P ahead of R and
       sends R first. Holding start cells in dispatch order instead makes
       P wait behind an NP refused for lack of NP credit.
     - critical
     - Local streams use the remote waiting rule, with the ack taken when
       the leaf grants the start cell. An NP, or a Cpl that may not pass P,
       is granted a path only after every older P start of its stream has
       been granted, and P never waits for an NP.
     - Murphi message model ``ordering_msg_local`` and the planted faults
       ``fault_local_no_wait`` and ``fault_local_lane_by_class``
       (``make model``), ``plsel_local_c1_p8`` (passes), ``plsel_local_np_writes_p8`` (passes),
       ``ordq_local_path_p8`` (passes), ``top_ord_local_read_after_write`` (passes),
       ``top_ord_local_np_zero`` (passes)
   * - C2
     - A broadcast copy to a port that maps the TC to VC1 is refused and
       held by zero VC1 credit. The last VC0 copy is granted and frees the
       units, and the held copy is later read from reused units.
     - critical
     - A copies-outstanding count per broadcast. The units are freed when
       every copy's end cell has been granted.
     - ``rdp_race_p8`` (passes), ``ordq_bcast_p8`` (passes), ``top_bcast_vc1_held`` (passes), ``ordq_bcast_burst_p8`` (passes),
       ``top_bcast`` (passes)
   * - C3
     - Two 17-cell TLPs of one class arrive at a tx on both lanes. Staging
       credit given in rotation leaves each half staged and the link stuck
       in mid-TLP. Without the NP reservation two 128-bit compare-and-swaps
       can do the same.
     - critical
     - Staging credit goes to the lane of the class's oldest incomplete
       TLP, with one guard cell per class, now for NP as well.
     - ``tx_partial`` (passes), ``tx_case2`` (passes)
   * - C4
     - Gating reads on the leaf's registered credit, one cycle old, with the
       cell reaching the allocator a cycle after the read, makes the loop
       seven cycles. One packet then runs at 5/7 of a cell a cycle.
     - major
     - The leaf publishes its credit plus the returns in its return
       pipeline, and the read port gates on the credit the cell will find
       when it arrives.
     - ``rdp_rate_p8`` (passes) (one flow on one uplink, 1.000 cells a cycle),
       ``leaf_rate_p8`` (passes), ``top_perf_uniform`` (fails), ``top_perf_perm`` (fails, 80.1% against 85%)
   * - C5
     - With two-cell units per TLP, VC0 P at 48 headers and 752 data
       credits needs 472 cells and the floors of the other classes 60,
       over the 506 available, so the 800 ns loop is not covered.
     - major
     - Consecutive TLPs share units, a unit is taken only when a TLP opens
       or continues into one, and rx backs its credits with three half
       cells per header plus half a cell per data credit, with units
       stranded by out-of-order frees kept out of the advertised room.
     - ``rx_credit`` (passes), ``rxbuf_fill_ppl2`` (passes), ``buf_fill_ppl8`` (passes), ``buf_shared_ppl8`` (passes),
       ``top_fill_credits`` (passes)
   * - E1
     - Each of four leaves sends egress E one single-cell write, asks for
       nine cells, spends one and keeps eight. Each leaf's next TLP to E is a
       9-cell write, short by one, and asks for nine. The free credit is at
       most eight, so the oldest request is never granted whole, and no leaf
       releases because each holds an eligible TLP. E's class hangs.
     - critical
     - A leaf that asks gives its whole unspent balance back with the
       request and asks for the TLP's full length (at least nine cells, two
       for NP). The grant serves the asking TLP first and only the rest joins
       the balance, so a waiting leaf holds nothing. A grant that covers two
       TLPs of the asking port joins the balance only after the port's second
       spend.
     - ``plsel_ecr_e1_p8`` (passes), ``plsel_ecr_e1_p2`` (passes), ``tx_ecr_four_leaves`` (passes),
       ``tx_ecr_order`` (passes), ``top_ecr_mixed_sizes`` (passes), ``top_ecr_mixed_sizes_full`` (passes)
   * - E2
     - A 512-byte write is granted 17 cells and forwarded by cut-through, and
       its ingress link goes down after 11 beats. Rx closes it at 12 cells,
       tx frees 12 and the leaf spent 17, so five cells are lost for good
       and 17-cell TLPs are never granted again.
     - critical
     - At the end cell of a TLP cut short, tx returns the granted count less
       the cells staged, with the granted count computed from the header's
       Length by the rule that plane selection spends by.
     - ``tx_ecr_cut`` (passes), ``top_ecr_cut_short`` (passes), ``top_ecr_cut_short_full`` (passes)
   * - E3
     - With VC1 enabled, reads from all leaves are granted NP credit out of
       the shared remainder, and the partner then holds NP credits at zero.
       Lent credit cannot be taken back, so a 17-cell VC1 completion waits
       behind the stalled NP.
     - critical
     - NP is lent only from its own fixed allotment of eight cells, never
       from the shared remainder, and NP requests ask for at least two
       cells.
     - ``tx_ecr_np_stall`` (passes), ``plsel_ecr_np_stall_p8`` (passes), ``top_ecr_np_zero`` (passes),
       ``top_ecr_np_zero_full`` (passes)
   * - E4
     - At 92 percent each port writes and reads 0.80 cells a cycle in its own
       group of four banks. A read meets the writer in up to one cycle in
       four and retries, which alone uses the read port's 20 percent margin.
     - critical
     - Each ``fakeram7_64x256`` macro is its own bank, eight per port, still
       256 two-cell units per port.
     - ``buf_linerate_ppl8`` (passes; read stall rate 2.87%, 3.75% with two macros a bank), bank
       retries of 0.017 and 0.018 a cycle per read port in ``top_perf_uniform`` and ``top_perf_perm``
       (both fail their utilization targets)
   * - E5
     - A lane names read port R1 next owner after refusing its head start,
       and R1 then opens a later 17-cell packet to another port under the
       lookahead rule. The named uplink waits idle for R1 while it refuses
       every other read port, or, if the naming lapses, R1's head is passed
       over without limit.
     - major
     - A read port named next owner for its head packet's lane opens no later
       packet of that internal VC until the head has started.
     - ``rdp_named_p8`` (passes), ``rdp_pass_p8`` (passes), ``leaf_named_p8`` (passes),
       ``leaf_named_p2`` (passes)
   * - O1
     - Port 9's partner holds VC0 P header credits at zero. Writes from port 0
       to port 9 use up the egress credit of that class, and nine more stay in
       port 0's VC0 P queue. The host then reads register 0x158 of port 9, as
       software does before it sets Contain, to keep the trigger enables. The
       completion enters port 0's Cpl queue with nine P ahead and is held until
       the partner returns credit, so that software never contains the port.
       Every other read and completion from port 0 on VC0 waits the same way.
       The own-stream count that the P window replaced held the completion only
       behind P of its own stream.
     - major
     - The P-window hold was withdrawn, so NP and Cpl entries keep their
       own-stream counts and the completion waits only behind P of its own
       stream. A leaner form of the ordering queue must keep that count for an
       entry with more than eight P ahead (7 bits an entry, 476 bits a port).
     - A top-level test with nine or more writes queued for a port whose
       partner holds P credits at zero, followed by a configuration read (not
       yet run)
   * - O2
     - Port 9 reads 256-byte blocks from ports on leaves 0, 2 and 3, and their
       9-cell completions wait for egress credit, so each of those leaves has a
       9-cell VC0 Cpl ask pending at port 9. Port 1 writes 256 bytes at a time
       to port 9 and asks for two writes, 18 cells. The VC0 P class holds
       nothing, so the ask needs 14 cells of the shared remainder, while a Cpl
       ask, whose reserve is in use, fits once 9 are free. Cells come back at
       0.82 a cycle and a Cpl ask is granted each time 9 are free, so the P ask
       never fits. Only the oldest request of an internal VC can be granted, so
       no P reaches port 9 from any leaf while the reads go on, longer than the
       2,000 cycles that the testbench allows a posted TLP. A single 512-byte
       write (17 cells) waits the same way, and the two-TLP ask brings streams
       of 256-byte writes into the case.
     - critical
     - Tx keeps one claim on the shared remainder. A P or Cpl class whose
       oldest request has not fitted for 32 cycles, and which holds nothing
       beyond its reserve, takes the claim in turn with other such classes. While it
       stands, other P and Cpl classes are granted only what the remainder
       can spare beyond the claimant's request, so the claimant waits for at
       most 14 cells of other classes to drain after those 32 cycles.
     - ``tx_ecr_shared_wait`` and ``tx_ecr_shared_wait_p2`` (pass: a 17-cell
       ask against 9-cell asks of three classes from three leaves waited at
       most 80 cycles, and on the design before the claim it was granted 0
       times in 8,000 cycles). The
       top-level test with 256-byte writes and completions above the link
       rate to one egress port has not been written.
   * - W1
     - Port 9's link goes down while the host writes to it. Its available
       credit is zero while the link is down, so no P ask for port 9 is
       covered, none is staged and dropped, and once eight such writes head
       port 0's P queue the host's writes to every other port stop for as
       long as the link stays down. A contained port whose partner holds its
       credits does the same.
     - critical
     - While the port is contained or its link is down, tx lends as if every
       credit count were infinite, because it drops every staged TLP without
       taking credit.
     - ``top_link_down_mid_tlp`` and ``top_link_down_mid_tlp_full`` (pass),
       ``top_contain_mid_tlp``, ``top_contain_reads_out`` and
       ``top_contain_reads_out_full`` (pass). No test holds the partner's
       credits of a down or contained port.
   * - W2
     - Four leaves each hold an unspent 9-cell Cpl balance of port 9 when its
       link goes down for four cycles and comes back with a Cpl window of one
       header and 32 data credits. The four completions are staged and one
       leaves, and the partner then holds its Cpl credit, so 27 cells stay
       staged and a covered 17-cell write no longer fits.
     - critical
     - Not fixed. Credit lent before a link-down is carried onto the new
       link, and the recall brings back only what the leaves have not spent
       (known issues, ``tx_ecr_link_restart_carry``).
     - Not yet tested
   * - W3
     - The partner of a port offers VC0 P four headers and 64 data credits
       and leaves one header and 16 data credits after three 256-byte writes
       have started. The next 9-cell write needs at most 16 data credits,
       but the lender's bound counts 18, so the write waits for as long as
       the partner holds its credits.
     - critical
     - Partly fixed. The request carries cells, not data credits, so the
       bound counts two a cell. Such a write is lent within the bound on what
       stalled classes keep (W6), so it waits only while other stalled
       classes hold that bound. Carrying exact data would add a field to
       every ordering queue descriptor, the plane selection request and the
       balance (known issues, ``tx_ecr_dataless_wait``).
     - ``tx_ecr_trim_w1`` (passes) covers the single-TLP case only
   * - W4
     - Under the uniform target a third leaf's ask waits more than 32 cycles
       for room, so recalls go out every 32 cycles and release balances that
       their leaves are about to spend, including the second half of a
       two-TLP grant.
     - minor
     - A leaf releases on a recall only a balance it has not used since the
       last recall or idle tick, and clears the use marks of that port.
     - ``top_perf_uniform`` (61.6%, fails its target as before),
       ``top_perf_perm`` (passes, 85.9%), ``tx_vc_weights_*`` (pass, but for
       the two listed before the change)
   * - W5
     - Every two-TLP grant to a class with a one-header window is trimmed to
       one TLP, but the lending turn counted it as two, so the VC got about
       two thirds of its weighted share.
     - minor
     - A grant counts as two TLPs of the turn only when it has a count of two
       or more.
     - ``tx_vc_weights_*`` (pass, but for the two listed before the change).
       No test runs a one-header window under the turn.
   * - W6
     - Port 3's partner holds its VC0 P credits while port 0 broadcasts. The
       copy for port 3 is never covered, so it is never lent, the broadcast
       stays at the head of port 0's P queue, and the copies for the other
       ports and every later write of port 0 wait for as long as the hold
       lasts.
     - critical
     - A request that its partner's credit does not cover, or a Cpl request
       behind a P class lent beyond its credit, is lent while the classes
       that may keep their cells hold at most 18 cells of the remainder
       beyond their reserves (``STALL_SHARED``).
     - ``top_bcast_vc1_held``, ``top_bcast_vc_off`` (pass; both fail with
       lending only within credit). ``top_random_full``,
       ``top_stress_seed212`` and ``top_stress_seed217`` fail (known issues)
       in ways that fit this bound.

Verification
============

The switch is checked against one transaction-level reference model that is
written from the Interface, Transaction ordering and Configuration registers
documents without reading the RTL. Where the model and the RTL disagree,
those documents decide which one is fixed. Expected values always come from
the model or from an independent implementation, never from the design.

All simulation runs on Verilator 5.052 with assertions on, from random
initial state, on fixed seeds. The testbenches are class based and use plain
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
       and without back-pressure on the completion path
     - ``cfg_registers_ppl2``, ``cfg_registers_ppl8``,
       ``cfg_registers_stall_ppl8``
     - passes
   * - ``bpsw_rx`` with ``bpsw_route``
     - Header decode and checks, routing, P2P redirect, error events and
       the credit advertisement with its minimum, ceiling and restarts
     - ``rx_directed``, ``rx_random_a``, ``rx_random_b``,
       ``rx_random_redirect``, ``rx_credit``
     - passes
   * - ``bpsw_leaf``, ``bpsw_spine``
     - Allocation over six internal VCs, packets never interleaved within an
       internal VC on a lane, NP reservation, credit loops, the sustained
       rate of one internal VC, races and reset in mid-traffic
     - ``leaf_random_p8_s1``, ``leaf_random_p8_s2``, ``leaf_random_p2_s1``,
       ``leaf_random_p2_s2``, ``leaf_rate_p8``, ``leaf_rate_p2``,
       ``leaf_reset_p8``, ``leaf_reset_p2``, ``leaf_race_p8``,
       ``leaf_race_p2``, ``spine_fabric_p8_s1``, ``spine_fabric_p2_s1``,
       ``spine_fabric_p2_s2``, ``spine_fabric_p2_s7``, ``spine_rate_p8``,
       ``spine_rate_p2``
     - passes
   * - ``bpsw_tx``
     - Two lanes of one class, the guard cell, egress ordering across P, NP
       and Cpl, partner credit gating with the nullify refund, VC weights,
       Max Payload Size drops, the containment drain, latency, rate and
       reset
     - ``tx_random_s1``, ``tx_random_s2``, ``tx_random_rr``, ``tx_case2``,
       ``tx_mps``, ``tx_drain``, ``tx_drain_slow``, ``tx_latency``,
       ``tx_rate``, ``tx_reset``
     - passes
   * - ``bpsw_ordq``
     - Pass and bypass choice against the ordering table, P-ahead counts
       across sequence-number wrap, the broadcast side register, the local
       path, read ports with one open packet per internal VC and reset
     - ``ordq_random_p8_s1``, ``ordq_random_p8_s2``, ``ordq_random_p2_s1``,
       ``ordq_random_port0_p8``, ``ordq_random_port0_p2``,
       ``ordq_bcast_p8``, ``ordq_bcast_p2``, ``ordq_seq_wrap``,
       ``ordq_seq_wrap_cong``, ``ordq_seq_wrap_p2``,
       ``ordq_local_path_p8``, ``ordq_local_path_p2``, ``ordq_reset_p8``,
       ``ordq_reset_port0_p2``, ``ordq_ahead_any_p_p8``,
       ``ordq_ahead_any_p_p2``
     - passes
   * - ``bpsw_plsel``
     - Path rules, bound-plane dispatch and ack counts, off-bound counts,
       flow-table binds that collide, IDO bounds, rebinding with a write
       pending, and plane choice
     - ``plsel_random_p8_s1``, ``plsel_random_p8_s2``,
       ``plsel_random_p2_s1``, ``plsel_random_p2_s2``,
       ``plsel_flow_collision_p8``, ``plsel_flow_collision_p2``,
       ``plsel_ro_burst_p8``, ``plsel_ro_burst_p2``, ``plsel_reset_p8``,
       ``plsel_ido_bound_p8``, ``plsel_ido_bound_p2``,
       ``plsel_rebind_pending_p8``, ``plsel_rebind_pending_p2``
     - passes
   * - ``bpsw_plsel``
     - Reset in mid-traffic at two ports per leaf
     - ``plsel_reset_p2``
     - fails

Top-level environment
---------------------

The top-level testbench drives every port through a DLL bus functional
model (BFM). The receive BFM sends per-port sequences against the switch's
credit advertisement and follows the contiguous-TLP rule. The transmit BFM
throttles ``i_tx_ready`` and returns partner credits at a programmed rate,
including zero for long periods and infinite. A link BFM raises and drops
``i_link_up``. Configuration and error stimulus goes through port 0 as
configuration requests.

The reference model routes every TLP with the configuration in force and
predicts its egress port, its egress VC, generated completions and MSI
writes, drops and nullified TLPs. Where the Interface document says that an
order or outcome is free, the model accepts each allowed result. The
scoreboard matches every TLP that leaves against the model and reports any
lost, duplicated, corrupted or unexpected TLP. The ordering checker flags
every pair of delivered TLPs that the ordering table forbids, as the
Transaction ordering document applies it, and every posted TLP that has not
left 2,000 cycles after its egress port has the partner credits for it. The
credit checker tracks both credit directions of every port, including
restarts and nullified TLPs.

Header decode and completion synthesis are also checked against vector
files whose headers are packed and unpacked by cocotbext-pcie's ``Tlp``
class, an implementation independent of the design.

Top-level tests
---------------

``bpsw_top`` is not yet integrated (see the Architecture document), so no
top-level test can build, and every test below is in the state "not yet
run". The tests run at two ports per leaf and two planes, except those
marked full, which run the full build.

.. list-table::
   :header-rows: 1
   :widths: 26 62 12

   * - Feature
     - Tests
     - State
   * - End-to-end forwarding
     - ``top_smoke``, ``top_bringup``, ``top_random``, ``top_smoke_full``,
       ``top_bringup_full``, ``top_random_full`` (full)
     - not yet run
   * - Ordering
     - ``top_ord_ro_burst``, ``top_ord_multi_cpl``, ``top_ido_two_req``,
       ``top_seq_wrap``, ``top_np_credit_zero``,
       ``top_ord_local_read_after_write``,
       ``top_ord_read_after_waiting_write``,
       ``top_ord_ido_same_requester``, ``top_ord_rebind_pending_write``
     - not yet run
   * - Adaptive planes
     - ``top_ord_flow_hash_collision``
     - not yet run
   * - Credits
     - ``top_fill_credits``, ``top_nullify_credits``, ``top_cas128_first``,
       ``top_vc0_stall_vc1_flow``
     - not yet run
   * - Routing and configuration
     - ``top_cfg_cpl_starved``, ``top_bcast``, ``top_window_rewrite_reads``,
       ``top_tc_vc_map``, ``top_cfg_space``
     - not yet run
   * - Header decode and completion synthesis
     - ``top_hdr_vectors``
     - not yet run
   * - Errors and containment
     - ``top_malformed``, ``top_ur_msi_under_load``, ``top_poisoned``,
       ``top_contain_mid_tlp``, ``top_contain_reads_out``
     - not yet run
   * - Links and reset
     - ``top_link_down_mid_tlp``, ``top_link_cycle``,
       ``top_reset_mid_traffic``, ``top_reset_first_cycle``
     - not yet run
   * - Performance (full)
     - ``top_perf_uniform``, ``top_perf_perm``, ``top_perf_latency``
     - not yet run

Every row of the Design review document names the tests and runs meant to
check it, each with its state.

Mutants
-------

The rows below are deliberate test bugs: one-line RTL mutants, each applied
to a copy of the RTL and never to the design. A script drew them over
candidate lines of all units, and each row names the test that must catch
it. ``make mutants`` runs the rows of the units whose own tests pass. A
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
     - M01, M03, M04, M06, M08, M09, M10, M12, M18, M19, M20, M21, M24, M25,
       M26, M28, M29, M33, M35
   * - survived, listed as known issues
     - M05, M07, M14, M22, M23, M27, M30, M31, M32, M34
   * - dropped because they do not build
     - M02, M11, M13, M15, M16, M17

Every survivor needs a new test or a proof of equivalence. Until then it is
in the known-issues list, so it does not fail ``make mutants``.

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

``make formal`` runs one SymbiYosys proof on ``bpsw_plsel`` at two ports
per leaf, two planes and two flow entries, with a harness that returns acks
no sooner than the path from choice to staging allows. Task ``pins`` is a
bounded model check of depth 24 of these properties: a flow keeps its plane
while it has dispatches in flight, two ports that ask for one flow entry in
one cycle get one plane, an NP or Cpl without ``pass_p`` waits for every
earlier P of its stream, a plain P follows every P of its stream still in
flight, and every response comes a fixed number of cycles after its
request. Task ``reach`` is a cover run of depth 20 that shows the harness
reaches those cases. Any status other than PASS fails
the target. The bounded check proves nothing beyond its depth. The
ordering, no-loss and progress properties of the test plan have no proof
yet. In the one run of ``make formal`` so far, task ``pins`` failed: the
bounded check reached a failing assertion at step 20, and no trace could be
written because the witness conversion of the tool crashed. The run also
treated 5,535 undriven bits of the ack queue's read path as free inputs,
which can produce a failure that the RTL cannot reach. The failure has not
yet been analysed. Task ``reach`` was stopped at step 14 of 20 by the
time limit of that run, so it has no result either.

Coverage
--------

The cover points of the test plan are every ordering table cell hit with
both outcomes, every path rule of plane selection taken, bound-plane
rebinds, flow-table collisions, each internal VC stalled in the middle of a
TLP, bank jumps in the buffer, both tx lanes carrying one class, nullified
TLPs of every cause, credit restarts with TLPs still stored, every
generated TLP kind, and reset in mid-traffic. Together with 90% of RTL
lines and branches they are the goal of a ``make coverage`` target, which
does not exist yet, so no coverage has been measured.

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
     - Every unit test passes except ``plsel_reset_p2``, which fails
       because of its testbench (a known issue)
     - ``make test``
   * - Top-level tests
     - not yet run, because the top level is not yet integrated
     - ``make test``
   * - Utilization and latency targets
     - not yet measured
     - ``make test``
   * - Ordering models
     - five models pass, eleven planted faults caught
     - ``make model``
   * - Mutants
     - 19 killed, 10 survivors listed as known issues
     - ``make mutants``
   * - Formal proof
     - fails (task ``pins``), not yet analysed
     - ``make formal``
   * - Line and branch coverage
     - not available, the target does not exist
     - none
   * - Storage
     - 5,534,980 bits against the 5,242,880-bit target, missed, partly
       counted from the elaborated RTL
     - ``make synth``

Verification
============

The switch is verified against one transaction-level reference model that is
written from the Interface, Transaction ordering and Configuration registers
documents without reading the RTL. Where the model and the RTL disagree,
those documents decide which one is fixed. Expected values always come from
the model or from an independent implementation, never from the design.

All simulation runs on Verilator 5.052 with assertions on, from random
initial state, on fixed seeds. The testbench is class based and uses plain
classes, mailboxes and tasks.

Unit testbenches
----------------

Only the hardest units have a testbench of their own. Each one checks its
unit against a small model of that unit's rules. The rx and cfg testbenches
are not yet listed in the test runs.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - What the testbench checks
     - Tests
   * - ``bpsw_buf``
     - Writer and reader at random load, cut-through reads, discard walks,
       fragmented free rows and link jumps, no cell lost or shared, the
       read stall rate and reset in mid-traffic
     - ``buf_random_ppl8``, ``buf_random_ppl2``, ``buf_frag_ppl8``,
       ``buf_frag_ppl2``, ``buf_linerate_ppl8``, ``buf_reset_ppl8``,
       ``buf_reset_ppl2``
   * - ``bpsw_leaf``, ``bpsw_spine``
     - Allocation over six internal VCs, packets never interleaved within an
       internal VC on a lane, NP reservation and release, credit loops, and
       the sustained rate of one internal VC
     - ``leaf_random_p8_s1``, ``leaf_random_p8_s2``, ``leaf_random_p2_s1``,
       ``leaf_random_p2_s2``, ``leaf_rate_p8``, ``leaf_rate_p2``,
       ``spine_fabric_p8_s1``, ``spine_fabric_p2_s1``,
       ``spine_fabric_p2_s2``, ``spine_rate_p8``, ``spine_rate_p2``
   * - ``bpsw_tx``
     - Two lanes of one class, the guard cell, egress ordering across P, NP
       and Cpl, partner credit gating with the nullify refund, VC weights,
       Max Payload Size drops and the containment drain
     - ``tx_random_s1``, ``tx_random_s2``, ``tx_random_rr``, ``tx_case2``,
       ``tx_mps``, ``tx_drain``, ``tx_latency``, ``tx_rate``
   * - ``bpsw_ordq``
     - Pass and bypass choice against the ordering table, P-ahead counts
       across sequence-number wrap, the broadcast side register and read
       ports with one open packet per internal VC
     - ``ordq_random``, ``ordq_seq_wrap``
   * - ``bpsw_plsel``
     - Path rules, bound-plane dispatch and ack counts, off-bound counts,
       flow-table binds that collide, and plane choice
     - ``plsel_random``, ``plsel_flow_collision``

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
Transaction ordering document applies it, and any posted stream that stops
behind non-posted requests stalled on credits while its own credits are
available. The credit checker tracks both credit directions of
every port, including restarts and nullified TLPs.

Header decode and completion synthesis are also checked against vector
files whose headers are packed and unpacked by cocotbext-pcie's ``Tlp``
class, an implementation independent of the design.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Top-level tests
   * - End-to-end forwarding
     - ``top_smoke``, ``top_bringup``, ``top_random``
   * - Ordering
     - ``top_ord_ro_burst``, ``top_ord_multi_cpl``, ``top_ido_two_req``,
       ``top_seq_wrap``, ``top_np_credit_zero``, and the directed tests
       that the Transaction ordering document names for the model
       counterexamples
   * - Adaptive planes
     - ``top_flow_hash_collision``, ``top_perf_perm``
   * - Credits
     - ``top_fill_credits``, ``top_nullify_credits``, ``top_cas128_first``,
       ``top_vc0_stall_vc1_flow``
   * - Routing and configuration
     - ``top_cfg_cpl_starved``, ``top_bcast``, ``top_window_rewrite_reads``,
       ``top_tc_vc_map``
   * - Header decode and completion synthesis
     - ``top_hdr_vectors``
   * - Errors and containment
     - ``top_malformed``, ``top_ur_msi_under_load``, ``top_poisoned``,
       ``top_contain_mid_tlp``, ``top_contain_reads_out``
   * - Links and reset
     - ``top_link_down_mid_tlp``, ``top_link_cycle``,
       ``top_reset_mid_traffic``, ``top_reset_first_cycle``
   * - Performance
     - ``top_perf_uniform``, ``top_perf_perm``, ``top_perf_latency``

Every row of the Design review document names the test or run that covers
it. Each counterexample of the Murphi models in ``make model`` becomes a
directed test.

Cover points
------------

The test plan's cover points are read from the coverage data file, because
covergroup queries do not report in this simulator. They include every
ordering table cell hit with both outcomes, every path rule of plane
selection taken, bound-plane rebinds, flow-table collisions, each internal
VC stalled in the middle of a TLP, link jumps in the buffer, both tx lanes
carrying one class, nullified TLPs of every cause, credit restarts with
TLPs still stored, every generated TLP kind, and reset in mid-traffic.

Mutants, formal and coverage
----------------------------

``make mutants`` applies 30 one-line RTL faults, each to a copy of the RTL,
and runs the test that is listed to catch it. The faults are deliberate
test bugs, drawn by a script over lines of all units with half in control
logic, and listed in one table with the old text, the new text and the
catching test. A build error or a wall-clock time-out does not count as a
kill, and the testbench's cycle watchdog does. A survivor gets a new test or
is proved equivalent, and at most two are waived, each with its reason.

Two further targets join once every unit runs at the top level, and
neither exists yet. ``make formal`` will prove with SymbiYosys, at two
planes and two flows, that a flow stays pinned to its plane while it has
TLPs in flight, together with the ordering, no-loss and progress properties
of the test plan. Each bounded proof states its depth, and each property is
also written as concurrent SVA and run in simulation. ``make coverage``
will require 90% of RTL lines and branches and the cover points above, with
a reason for each exclusion.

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

No test, proof or mutant run has been made at the time of writing. The
table is filled from the runs, each figure with the make target that
produced it.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Target
     - Result
     - Measured by
   * - Unit and top-level tests
     - not yet run
     - ``make test``
   * - Utilization and latency targets
     - not yet measured
     - ``make test``
   * - Line and branch coverage
     - not yet run
     - ``make coverage``
   * - Mutants
     - not yet run
     - ``make mutants``
   * - Formal proofs
     - not yet run
     - ``make formal``
   * - Storage
     - not yet measured
     - ``make synth``

# Baffin-PSW

Baffin-PSW is a PCIe 5.0 switch IP in SystemVerilog: 32 x4 ports (port 0 upstream), two virtual channels,
and a folded Clos fabric of four leaves and eight planes with adaptive plane selection that keeps PCIe
ordering. Every leaf stores what its eight ports receive in a 128 KiB shared packet buffer and sends it
to a local egress port or up one of the planes to the egress port's leaf.

```
        port 0..7                                   port 24..31
   rx -> route -> buf -> ordq/plsel          rx -> route -> buf -> ordq/plsel
                          |                                        |
                     +----v-----+      +---------+            +----v-----+
                     |  leaf 0  |<====>| plane 0 |<==========>|  leaf 3  |
                     | 16 in    |<====>|   ...   |<==========>|          |
                     | 24 out   |<====>| plane 7 |<==========>|          |
                     +----+-----+      +---------+            +----+-----+
                          |                                        |
                     tx (2 lanes each)                        tx (2 lanes each)
        bpsw_cfg (configuration space of all ports)   bpsw_err x4 (errors, containment, MSI)
```

## Status

`bpsw_top` is on the main line at both sizes (`PORTS_PER_LEAF` and `NUM_PLANES` of 8, and of 2),
with every unit instantiated. Each tx lends its staging to the leaves as egress credit, counted in
cells and in the TLPs those cells may start, which plane selection asks for and spends before a TLP
enters the fabric. Tx lends freely what the link partner's credit covers and only a bounded part of
the shared staging beyond it, and recalls balances that the leaves keep without spending them. It
writes two cells a cycle into two staging banks. Read ports read before they take fabric credit, read a refused cell again and pass a
held head packet with the packet behind it. The buffer stores TLPs in two-cell units shared between
consecutive TLPs, one bank per macro, and local streams wait for the leaf's grant of older posted
start cells. `dv/known_issues.txt` lists every test,
target and feature that does not work yet, with its reason.

| Unit | Instances | Own tests (`make test`) |
|---|---|---|
| bpsw_rx | 32 | `rx_*`: decode, checks, credit advertisement, TLPs closed early, fatal and message events |
| bpsw_route | 4 | `route_*`: every response against a reference model, Command register gating |
| bpsw_buf | 4 | `buf_*`, `rxbuf_*`: data integrity, unit leaks, frees in both orders, read stall rate |
| bpsw_ordq | 32 | `ordq_*` (scheduler), `rdp_*` (read port): ordering table, replay, cut-through, broadcast |
| bpsw_plsel | 4 | `plsel_*`, `formal_sva_*`: waits, pinning, local acks, hash collisions, egress credit |
| bpsw_leaf, bpsw_spine | 4, 8 | `leaf_*`, `spine_*`: loss, interleaving, fairness, one-VC rate |
| bpsw_tx | 32 | `tx_*`: egress ordering, credit gating, egress credit lending, two staging writes a cycle, VC weights, drain |
| bpsw_cfg, bpsw_err | 1, 4 | `cfg_*`: registers, UR and drain completions, containment, MSI, INTx, PME_TO_Ack |
| bpsw_top | 1 | `top_*`: class-based testbench in `dv/top` with a reference model and ordering checker |

## Measured results

| Figure | Target | Result | Make target |
|---|---|---|---|
| Zero-load cut-through latency across leaves | at most 36 cycles | 30 cycles | `make test` (`top_perf_latency`) |
| Egress utilization, uniform random, 256-byte writes | at least 92% | 61.6%, missed | `make test` (`top_perf_uniform`) |
| Egress utilization, next-leaf permutation | at least 85% | 85.9% | `make test` (`top_perf_perm`) |
| One flow on one uplink through the read port | at least 0.95 cells a cycle | 1.000 | `make test` (`rdp_rate_p8`) |
| One stream of single-cell writes through the ordering queue | one TLP a cycle | 1.000 against the testbench's read-port model | `make test` (`ordq_small_tlp_stream_p8`) |
| One internal VC through one fabric hop | 1 cell a cycle | 1.000 | `make test` (`leaf_rate_p8`, `spine_rate_p8`) |
| Buffer read stall rate, eight writers and readers at line rate | under 20% with refusals and lane waits | 2.87% | `make test` (`buf_linerate_ppl8`) |
| Total storage | at most 5,242,880 bits | missed, 5,401,923 bits summed from the unit runs of the current RTL (the spine's figure derived, see `storage_total` in the known issues), the ordering queues 132,352 bits over their line | `make synth` (per unit) |
| Layout of one leaf and one plane, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | missed, only bpsw_route has passed on the current RTL, as the layout table below gives | `make pnr` (per unit) |
| Top-level netlist at two ports per leaf and two planes | `top_smoke` passes, control outputs known after reset from unknown state | not yet run, synthesis of the top level stopped for lack of memory | `make netlist` |
| Worst setup slack at 600 MHz, slow corner | 0 ps or more | missed by bpsw_plsel (-643.8 ps), bpsw_buf (-224.1 ps), bpsw_ordq (-122.1 ps) and bpsw_leaf (-1.8 ps), met by the other units, as the synthesis table below gives | `make synth` (per unit) |
| Line and branch coverage | 90% each, and every cover point | 99.8% of line points and 99.1% of branch points over the unit and two-port top-level tests; 66 of 66 cover points hit | `make coverage` |
| Mutants | 30 rows, every survivor killed or proved equivalent, at most two waived | 30 rows: 23 killed, 5 proved equivalent on the current RTL (M22, M32, M39, M44, M47), 2 waived (M14, whose proof on the current RTL is undecided, and M45), none surviving | `make mutants`, `scripts/mutants.py equiv` |
| Plane selection proof | pass | four tasks pass, pinning and waits bounded at depth 14 | `make formal` |
| Ordering models | pass | four of five runs pass, every planted fault caught; `ordering_msg` ran past five minutes on a loaded machine | `make model` |

## Use

| Command | What it does |
|---|---|
| `make lint test elab coverage formal mutants` | the checks run on every change (`.ci/run` runs the same and prints a summary) |
| `make model` | Murphi models of the ordering protocol (installs `rumur`) |
| `make synth` | synthesizes and times every unit at full size on ASAP7 and counts its storage from its netlist (`syn/run.sh`) |
| `make pnr` | lays out every unit of one leaf and one plane on ASAP7 and checks the routed result (`syn/run.sh`, outside CI) |
| `make netlist` | synthesizes `bpsw_top` at two ports per leaf and two planes, runs `top_smoke` on the netlist in Verilator and checks in Icarus that it leaves reset from unknown state with every control output known (`syn/netlist.sh`, outside CI) |
| `make formal` | SymbiYosys proofs of plane selection |
| `make coverage` | line, branch and cover-point coverage from the data that `make test` leaves |
| `python3 scripts/gen_hdr_vectors.py` | regenerates `dv/tests/cases/hdr_vectors.txt` with cocotbext-pcie 0.2.16 in a virtual environment under `build/` |

The check command for continuous integration is `.ci/run`. It runs the six targets of the first row in three
chains side by side on a machine with at least 8 cores and 20 GiB of available memory, and in two chains
otherwise, with job counts taken from `nproc`. In two chains `make formal` runs first in the second chain, beside
`make test`, and `make lint`, `make elab` and `make mutants` follow it at nice 10. It installs ccache where it is
missing, and the simulation builds of `make test` and `make mutants` then compile through one object cache in
`build/ccache`. At its end it prints the wall-clock and processor time of each target and of the whole run, with
the core count. The runner of `make test` prints the processor time of every build (Verilator and the C++
compile) and of every test in its result lines, then the processor time of each build with its tests, largest
first, and the totals.

The run must finish within 120 minutes on a 2-core machine, so its processor time must stay under 7,200 s on
two cores, and it aims at half an hour on 8 cores. No run on two cores has been made, so the 2-core figure is an
estimate from processor time. The last complete `.ci/run`, on a clean clone on 8 cores with little else running, passed all six
targets in 1,514 s and used 11,804 s of processor time (`make test` 9,511 s, `make mutants` 1,444 s, `make elab`
419 s, `make lint` 236 s, `make formal` 178 s, `make coverage` 16 s), at least 5,902 s on two cores. An earlier
run, on a machine shared with one layout, used 25,222 s. Processor
time grows with the load of the machine, because the jobs share caches and cores. The build of `top_small`, for
example, took 1,335 s at a load of 30 to 44 and 779 s at a load of 15 to 22.

The figures below are those of `make test` measured build by build with its runner and options on an 8-core
machine at a load of 15 to 22, without the object cache. The executable of `top_full` was built from the same
sources with the same options in another folder, and its tests ran on it through the runner's own test step.

| Part of `make test` | Build (s) | Tests (s) | Together (s) |
|---|---|---|---|
| `top_full`, 45 tests | 2,618 (Verilator 360) | about 5,630 (2,515 for the 12 longest) | about 8,250 |
| `top_small`, 102 tests | 779 (Verilator 78) | 1,262 | 2,041 |
| 23 unit benches and `formal_sva`, 222 tests | 2,461 (Verilator 190) | 907 | 3,368 |
| `make test` | 5,858 | about 7,800 | about 13,660 |

The 12 longest tests of `top_full` were measured, and the other 33 are scaled from their wall-clock times in
`dv/test_durations.txt` by the ratio of processor to wall-clock time of the 12 (0.53).

With the other targets at the figures of the last `.ci/run`, the run needs about 8,460 s on two cores (half of
16,910 s). The longest chain of dependent steps is the single-threaded Verilator pass of `top_full`, its C++
compile on two cores and its longest test, about 1,950 s, which the other work overlaps. Adding it in full gives
10,410 s. The twelve largest tests are all of `top_full`, at 5.2 to 7.2 ms of processor time a cycle against
0.6 ms for `top_small` without coverage and 0.85 ms with it. Every top-level test first enumerates the switch
through port 0, one configuration request at a time. At full size that takes 10,500 to 11,900 cycles, 38% of the
cycles of the 12 measured tests of `top_full`, and at two ports per leaf 20% of the cycles of the tests.
The top-level tests end when the switch has drained. Their `+cycles` argument is only the cycle watchdog, so no
test runs idle to its limit. Each test of a unit bench runs its `+cycles` of stimulus and then drains.

The options below were measured and are not used. Results must stay the same, since a test whose random
stimulus changes can pass or fail differently.

| Option | Measured | Result |
|---|---|---|
| `-Os` for the per-cycle code | `top_small` without coverage: 727 s had begun 84 of the 193 compiles, which take 429 s in all at `-O1` | compile too slow, stopped |
| `-O2` for the per-cycle code | `top_small`: 547.5 s for 10 of its files, which take 105.7 s at `-O1` | compile too slow |
| Runtime library at `-O2` (`OPT_GLOBAL`) | `top_smoke`, `top_bcast`, `top_random`, `top_reset_repeat` in 116.8 s against 108.2 s | no faster |
| Two output groups (`--output-groups 2`) | `plsel_p8` compile 349 s against 347 s with one object per file | no faster |
| Line coverage off in the testbench files (Verilator control file) | `plsel_p8` build 298 s against 364 s, but `plsel_random_p8_s1` ran other stimulus from the same seeds (766,001 checks against 748,526) | stimulus changes |

The C++ levels of the unit benches were chosen from the figures below, measured one build at a time with the
runner of `make test` at nice 10 on an 8-core machine at a load of 30 to 47, with coverage as `make test` builds
them. Every test passed with the same check counts at every level.

| Build | C++ level | Build (s) | Tests | Tests (s) |
|---|---|---|---|---|
| `fabric_p8` | `-O1`, as built | 561 | all 8 of its tests | 59 |
| `fabric_p8` | `-O0` | 367 | all 8 of its tests | 229 |
| `ordq_p2` | `-O1` | 231 | all 5 of its tests | 7.1 |
| `ordq_p2` | `-O0`, as built | 68 | all 5 of its tests | 27.0 |
| `buf_ppl2` | `-O1` | 94 | all 4 of its tests | 2.5 |
| `buf_ppl2` | `-O0`, as built | 58 | all 4 of its tests | 7.9 |
| `ordq_p8` | `-O1`, as built | 138 | `ordq_random_p8_s1`, `ordq_random_p8_s2`, `ordq_reset_p8`, `ordq_local_path_p8` | 9.7 |
| `ordq_p8` | `-O2` | 218 | the same | 7.4 |
| `rdp_p8` | `-O1`, as built | 768 | `rdp_random_p8_s1`, `rdp_cut_through_p8`, `rdp_stall_p8` | 53.8 |
| `rdp_p8` | `-O0` | 238 | the same | 240.8 |
| `tx_tb` | `-O1` | 220 | `tx_random_s1`, `tx_vc_weights_3to1`, `tx_ack_burst` | 6.1 |
| `tx_tb` | `-O0`, as built | 87 | the same | 33.5 |
| `leaf_p8` | `-O1` | 309 | `leaf_random_p8_s1`, `leaf_reset_p8`, `leaf_rate_p8` | 11.1 |
| `leaf_p8` | `-O0`, as built | 165 | the same | 59.9 |
| `plsel_p8` | `-O1`, as built | 600 | `plsel_random_p8_s1` | 22.1 |
| `plsel_p8` | `-O0` | 232 | the same | 125.0 |

`rdp_p8`, `plsel_p8` and `fabric_p8` stay at `-O1`, because their tests would lose more at `-O0` than their
builds gain, and so do `ordq_port0_p2` and `formal_sva`, whose `-O0` builds saved 37 s and 12 s and cost 35 s and
7 s in their tests. Mutants M20 and M37 are still killed by `tx_random_s1` at `-O0`, and M05 and M27 by
`leaf_random_p8_s1` and `leaf_fair_p8` (`python3 scripts/mutants.py run` with their `--id`).

Both flows take `FLOW_HOME`, the flow directory of OpenROAD-flow-scripts, and use one config
(`syn/common.mk` with `syn/synth.mk` or `syn/pnr.mk`) and one SDC (`syn/bpsw.sdc`) for every unit.
Without `FLOW_HOME`, or with a folder that holds no flow Makefile, both fail at once.
`make synth` builds each unit with 8 ports per leaf and 8 planes and times its ports against the budgets of
the Architecture document (Unit boundaries). Its summary prints each unit's storage
beside its row of the storage table (Architecture document, Storage) and fails on a unit without a count,
negative slack or a total over 5,242,880 bits. `make pnr` lays out the units below, the five past 40,000 cells
at a reduced size, and `syn/signoff.tcl` fails a unit on a missing report, an unrouted net, a router DRC
violation or negative setup or hold slack at the slow (WC) or fast (BC) corner.

Both targets run units side by side, the largest first. A unit starts when a job slot is free and its
memory figure in `syn/run.sh` fits in the memory that was free at the start. `JOBS` sets the number of
slots (by default the cores, or half of them for layout, where each unit takes `NUM_CORES`, 2 by default),
`MEMORY_GB` the memory, and `RUN_LIMIT` the seconds one flow run of a unit may take (3,600 for synthesis and
14,400 for layout). A unit that fails, crashes or runs past its limit counts as failed, and each target ends
with `N passed, N failed`. Neither target has been run whole on the current RTL, so no time is given for it.

The synthesis figures below come from `make synth` run one unit at a time (`syn/run.sh synth OUT UNIT`)
with `NUM_CORES=2` on a shared machine. Slack is the worst setup slack at the slow corner with the budgets of
the Architecture document (Unit boundaries), and storage is the unit's count times its instances. Rows marked
as an earlier run were not synthesized again on the current RTL. The leaf, the buffer and plane selection
keep their hierarchy through synthesis, so that each kept module is mapped on its own and a repeated one only
once. Flat, the leaf did not finish technology mapping within the time limit.

| Unit | Instances | Cells | Worst setup slack (ps) | Worst path | Storage (bits) |
|---|---|---|---|---|---|
| bpsw_leaf | 4 | 373,840 | -1.8 | read-port cell input (`i_rp_cell`) to a lane code register (`code_lane`) | 101,984 |
| bpsw_tx | 32 | 55,094 | +4.7 | valid input of a lane (`i_valid`) to a staging bank count register (`used_r`) | 570,624 |
| bpsw_plsel | 4 | 279,784 | -643.8 | plane occupancy tick counter (`occ_tick_r`) through the dispatches of the ports to a plane occupancy flag (`occ_used_r`), see `plsel_timing` | 57,360 |
| bpsw_spine | 8 | 79,385 | +5.7 | earlier run: a register that synthesis left unnamed to the downlink cell output (`o_cell`) against the fabric link budget | 86,720 (derived, see `storage_total`) |
| bpsw_ordq | 32 | 143,785 | -122.1 | leaf start status input (`i_start_stat`) to a read-port slot register (`u_rdp.slot_ready_r`) | 282,752 |
| bpsw_route | 4 | 98,605 | +271.1 | earlier run: request input (`i_req`) to a window hit register (`s1_win_hit_r`) | 0 |
| bpsw_rx | 32 | 22,434 | +367.9 | credit release input (`i_rel`) to a credit register (`u_credit`, `stored_extra_r`) | 17,088 |
| bpsw_buf | 4 | 226,791 | -224.1 | read pointer input (`i_rd_ptr`) to the read ready output (`o_rd_ready`), see `buf_rd_handshake` | 4,267,744 |
| bpsw_cfg | 1 | 49,830 | +587.6 | configuration output register (`o_cfg`) to a register request output (`o_reg_req`) | 6,419 |
| bpsw_err | 4 | 35,808 | +68.3 | configuration input (`i_cfg`) to the injection output (`o_inj`) | 11,232 |

The summary of `make synth` sorts the counted arrays into the rows of the storage table (Architecture
document, Storage). The figures below are the sums of the unit runs above.

| Row of the storage table | Line (bits) | Counted (bits) | Units counted |
|---|---|---|---|
| Leaf buffer SRAM | 4,194,304 | 4,194,304 | bpsw_buf (256 macros) |
| Tx staging SRAM, with the flops beside the register files | 524,288 | 524,288 | bpsw_tx |
| Buffer unit links, nullify marks and free lists | 73,728 | 73,440 | bpsw_buf |
| Fabric input buffers | 176,000 | 173,440 | bpsw_leaf 86,720, bpsw_spine 86,720 |
| Tx per-TLP arrays | 32,768 | 39,424, over | bpsw_tx |
| Egress credit | 12,000 | 19,600, over | bpsw_plsel 12,688, bpsw_tx 6,912 |
| Ordq descriptors, windows, read-port queues and P-ahead state | 150,400 | 282,752, over | bpsw_ordq |
| Plsel stream and flow tables | 40,960 | 44,672, over | bpsw_plsel |
| Error logs and queues, configuration arrays | 12,000 | 17,651, over | bpsw_err 11,232, bpsw_cfg 6,419 |
| Other leaf and spine arrays | 16,000 | 15,264 | bpsw_leaf |
| Arrays outside the storage table | 0 | 17,088, over | bpsw_rx (context and header pipelines) |
| Total | 5,242,880 | 5,401,923, over | |

A vector of one range counts as an array when it is written one entry at a time (Architecture document,
Storage). A flop that synthesis names after a process's local, where the local only copies a register,
counts with that register. The summary also prints the registers over 64 bits that are written whole and
so stay outside the count.

| Unit | Layout size |
|---|---|
| bpsw_rx, bpsw_cfg, bpsw_err, bpsw_ordq, bpsw_tx | full (`PORTS_PER_LEAF` 8, `NUM_PLANES` 8 where declared) |
| bpsw_route, bpsw_spine, bpsw_buf, bpsw_leaf, bpsw_plsel | reduced (`PORTS_PER_LEAF` 2, `NUM_PLANES` 2 where declared) |

A plane is always a 4 x 4 switch of 256-bit cells, and `PORTS_PER_LEAF` sets only a few routing bits in it,
so bpsw_spine synthesizes to 80,427 cells at the reduced size and no size brings it under 40,000 cells.
bpsw_cfg (49,830 cells) and bpsw_ordq (143,785 cells) are past 40,000 cells at full size and are still laid
out at full size. Hold repair may add buffers up to 60 percent of a unit's instances (`syn/repair.tcl`),
because bpsw_cfg drives about 6,200 output bits straight from its registers and each needs hold buffers
at the fast corner to meet the 2 percent output hold.

The layout figures below come from `make pnr` run one unit at a time (`syn/run.sh pnr OUT UNIT`) with
`NUM_CORES=2` on a shared machine. The slack columns are the sign-off figures of `syn/signoff.tcl` after
routing, and `dv/known_issues.txt` (`pnr_not_run`) gives the figures of the steps reached. Rows marked as an
earlier run were not laid out again on the current RTL.

| Unit | Size | Cells after synthesis | Furthest step | Routed nets | Router DRC | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| bpsw_rx | full | 22,434 | sign-off, failed (BC hold on `hdr_r`) | 28,809 of 28,809 | 0 | +160.8 ps | +41.3 ps | +471.0 ps | -27.5 ps |
| bpsw_cfg | full | 49,830 | detailed routing, stopped by the run limit in its first iteration | not reached | not reached | not reached | not reached | not reached | not reached |
| bpsw_err | full | 35,808 | detailed routing, ended for lack of memory | not reached | not reached | not reached | not reached | not reached | not reached |
| bpsw_route | reduced | 6,869 | sign-off, passed | 9,686 of 9,686 | 0 | +163.6 ps | +101.1 ps | +560.8 ps | +19.6 ps |
| bpsw_tx | full | 50,018 | earlier run: detailed routing, stopped for lack of memory | not reached | not reached | not reached | not reached | not reached | not reached |
| bpsw_plsel | reduced | 34,431 | earlier run: detailed routing, stopped in its first iteration | not reached | not reached | not reached | not reached | not reached | not reached |
| bpsw_spine | reduced | 80,427 | synthesis | not reached | not reached | not reached | not reached | not reached | not reached |
| bpsw_ordq, bpsw_buf, bpsw_leaf | | | not run | not reached | not reached | not reached | not reached | not reached | not reached |

## Documents

The specification is in `doc/`: Architecture, Interface, Registers, Ordering, Design review and
Verification. The register header for software is `sw/bpsw_regs.h`.

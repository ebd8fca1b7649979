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

Every unit exists in RTL, passes Verilator `-Wall` and slang, and elaborates cleanly in Yosys. The
top level is not yet on the main line: the per-cell credit reservation between the read ports and
the leaf is still open, so no test runs end to end yet. `dv/known_issues.txt` lists every test,
target and feature that does not work yet, with its reason.

| Unit | Instances | Own tests (`make test`) |
|---|---|---|
| bpsw_rx, bpsw_route | 32, 4 | `rx_*` smoke bench (routing against an independent table) |
| bpsw_buf | 4 | `buf_*`: data integrity, leaks, cut-through, fragmentation, read stall rate |
| bpsw_ordq | 32 | `ordq_*`: every dispatched pair against the ordering table, wrap, broadcast |
| bpsw_plsel | 4 | `plsel_*`: waits, pinning, hash collisions (one test is a known issue) |
| bpsw_leaf, bpsw_spine | 4, 8 | `leaf_*`, `spine_*`: loss, interleaving, credit conservation, one-VC rate |
| bpsw_tx | 32 | `tx_*`: egress ordering, credit gating, staging deadlock case, drain |
| bpsw_cfg, bpsw_err | 1, 4 | `cfg_*`: every register, UR and drain completions, containment, MSI |
| bpsw_top | 1 | top-level testbench in `dv/top`, not yet runnable on the main line |

## Measured results

| Figure | Target | Result | Make target |
|---|---|---|---|
| Zero-load cut-through latency across leaves | at most 36 cycles | not yet measured on the main line | `make test` (`top_perf_latency`) |
| Egress utilization, uniform random, 256-byte writes | at least 92% | not yet measured on the main line | `make test` (`top_perf_uniform`) |
| Egress utilization, next-leaf permutation | at least 85% | not yet measured on the main line | `make test` (`top_perf_perm`) |
| One internal VC through one fabric hop | 1 cell a cycle | 1.000 | `make test` (`leaf_rate_p8`, `spine_rate_p8`) |
| Buffer read stall rate, eight writers and readers at line rate | small | 3.1% | `make test` (`buf_linerate_ppl8`) |
| Total storage | at most 5,242,880 bits | 5,534,980 bits counted, missed | `make synth` |
| Ordering models | pass | five runs pass, twelve planted faults caught | `make model` |

## Use

| Command | What it does |
|---|---|
| `make lint test elab mutants` | the checks run on every change (`.ci/run` runs the same and prints a summary) |
| `make model` | Murphi models of the ordering protocol (installs `rumur`) |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7 per unit (`syn/run.sh`; neither passes yet) |
| `make formal` | SymbiYosys proof of plane pinning |
| `python3 scripts/gen_hdr_vectors.py` | regenerates `dv/tests/cases/hdr_vectors.txt` with cocotbext-pcie 0.2.16 in a virtual environment under `build/` |

The check command for continuous integration is `.ci/run`.

## Documents

The specification is in `doc/`: Architecture, Interface, Registers, Ordering, Design review and
Verification. The register header for software is `sw/bpsw_regs.h`.

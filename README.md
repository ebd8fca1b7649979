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

The block is being built unit by unit. The table says what exists and what has been run; the
known-issues list in `dv/known_issues.txt` says what does not work yet.

| Unit | RTL | Tests |
|---|---|---|
| to be filled | | |

## Use

| Command | What it does |
|---|---|
| `make lint test elab mutants` | the checks run on every change (`.ci/run` runs the same and prints a summary) |
| `make model` | Murphi models of the ordering protocol (installs `rumur`) |

The check command for continuous integration is `.ci/run`.

## Documents

The specification is in `doc/`: Architecture, Interface, Registers, Ordering, Design review and
Verification. The register header for software is `sw/bpsw_regs.h`.

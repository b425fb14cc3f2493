# Kaltern-DBA

Kaltern-DBA is the upstream dynamic bandwidth allocation engine for one port of a 10G-EPON OLT: 256 logical links on up to 128 ONUs, one 333 MHz clock, ASAP7. REPORT records from the MAC's MPCP parser enter the block, each link's grant is sized, the grant is placed on a round-trip-compensated receive timeline, and a GATE record leaves for the framer. Software programs the block through AXI4-Lite and commits parameter changes at polling-cycle boundaries while traffic runs. The grant rule and the limited service scheme follow "Dynamic Bandwidth Allocation Schemes to Improve Utilization under Non-Uniform Traffic in Ethernet Passive Optical Networks" (section II, Table I, and section III).

The ports, records and registers are specified in `doc/interface.rst`. `doc/architecture.rst` describes the units, `doc/verification.rst` the test plan and `doc/design_review.rst` the review findings and what covers them. Software includes `sw/kd_regs.h`.

## Block diagram

Units marked `*` are built. kd_stat and kd_map are specified and not written yet.

```
             s_axil                                        irq
               |                                            ^
          *kd_reg <------------- *kd_cfg ------------------+
               |                    |  commit, add and remove, drain
    s_rpt --> *kd_rpt --> *kd_alloc <--> *kd_fair
               ^    |        |
    re-poll    |    |        v
    bitmap ----+    |      *kd_tl --> *kd_gq --> m_gate     (polling build)
      ^             |        |    \--> kd_map --> m_map     (framed build)
      |             v        v
   *kd_bmon <-- s_burst    kd_stat
      |
   *kd_disc <-- registration records from kd_rpt

              *kd_ctx holds link and ONU context for every unit
```

## What works

The polling build (`kd_top_poll`, file list `rtl/kd_poll.f`) runs end to end in all three allocation modes:

- REPORT intake with the state, LLID, token, window and drift checks, bytes-to-quanta conversion, drop counters, the per-link re-poll entries, the polling-cycle tracking, and the level-table requests that keep the water level in step with link state and commits.
- Limited mode `max(min(R, GMAX), MIN_GRANT)`, weighted max-min mode (the reference paper's P2 generalized to per-link weights) and tiered SLA mode (fixed, then assured, then the weighted max-min excess up to each peak, with the minimum grant for every active link). kd_fair keeps the 256-entry level table ordered by demand level with running prefix sums and finds the water level by a pipelined four-way search and a radix-16 divider. kd_alloc adds each link's remainder carry and caps every grant with the per-cycle budget ledger, and bundles grants of one ONU.
- The grant timeline of the reference paper's Table I with `GATE_LEAD`, per-ONU overheads, the shared guard for bundled links, transmit deadlines, the lookahead limit, the overlap guard, reclaim of a cancelled last window and time loads.
- The deadline-ordered GATE queue with cancellation at the deadline, CANCEL re-polls, and withholding of the GATEs of a blocked ONU.
- The burst monitor: a 512-entry expected-window list merged with the `s_burst` segments, on-time, early, late, missing and rogue outcomes, retirement of every window with a RETIRE re-poll, miss counts and quarantine, and the rogue-ONU alarm with a block that software clears.
- Shadow and active global parameters, link and ONU tables in two banks, commits with every validation check, epochs, re-derivation of the level table at the commit point, and no grant computed from mixed values.
- Link add through REGISTER, ranging GATE and REGISTER_ACK with retries and random backoff, reranging of quarantined links, link removal through drain and DEREGISTER, discovery windows with collision backoff, and the registration FIFO for REGISTER_REQ records.
- Interrupts, an event FIFO and 32 counters.

## Building and testing

The test command is `make ci`, which runs lint, test, elab and mutants and prints the regression summary last. `bash .ci/run` installs what CI needs and runs it; on this 8-core machine the whole run took 11 minutes, most of it in the mutant builds. Outputs go to `build/`.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` with the waivers in `rtl/kd_lint.vlt`, and slang with `-Wextra -Werror`, over `rtl/kd_poll.f` |
| `make test` | builds the top-level testbench (`dv/tb`) and the unit benches of kd_tl, kd_gq, kd_fair, kd_bmon and the discovery schedule (`dv/unit`), runs every line of `dv/tests.list` and every unit bench, and ends with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) elaborates `kd_top_poll` and fails on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | runs the rows of `dv/mutants.tsv` for the units in `MUTANT_UNITS` |
| `make model` | runs the two Murphi models in `model/` with rumur (outside CI) |
| `make synth` | synthesizes and times the full polling build in the ASAP7 OpenROAD flow (outside CI) |
| `make pnr` | lays out each unit on its own from one config and SDC (`syn/`), because the full design is past 40,000 cells (outside CI) |

Simulation uses Verilator with `--assert`, random initial state (`--x-assign unique --x-initial unique`, `+verilator+rand+reset+2`) and the bound checkers in `dv/checkers/`. A test passes when it prints exactly one line `TEST PASSED <name>` and exits with zero. A line of `dv/tests.list` that carries `xfail <reason>` is a known issue: its failure is listed but not counted.

`dv/mutants.tsv` holds one-line faults planted on purpose in copies of the RTL, as deliberate test bugs. `scripts/mutant_draw` draws them, and `scripts/mutant_run` applies each to a copy of `rtl/` and runs its test. A mutant is killed when its test fails.

## Measured results

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| REPORT to GATE latency, 256 active links, one REPORT every 32 clocks or faster | 96 clocks | 25 clocks maximum | `make test` (`latency`) |
| limited-mode utilization, N = 16, Gmax 125 us, g 5 us, r 0.512 us | 58.60% ± 0.5 (from the rounded values) | 58.60% granted, 56.90% used | `make test` (`util_limited`) |
| commit landing during traffic | within two polling cycles | within one | `make test` (`commit_traffic`) |
| worst setup slack, slow corner, full size, before placement | no negative slack at 3.0 ns | +1.19 ns, 215,562 cells | `make synth` |

## Known issues

- kd_stat, kd_map and the framed build (`kd_top_frame`) are not built. kd_bmon already puts out the used quanta of every on-time segment for kd_stat, unconnected in the top.
- `ledger_binds_tiered` fails (listed as `xfail`): its stimulus does not yet make the tiered-mode ledger bind while an assured part is in the reserve, so that path of the reserve is not shown by a test. The weighted-mode reserve is (`ledger_binds`).
- A REGISTER_REQ is judged against the last discovery window placed. When the timeline places the next discovery window before the previous window's REGISTER_REQs arrive (a short `DISC_PERIOD` under long polling cycles), valid requests are dropped as `DROP_WINDOW`. The `discovery` test keeps `DISC_PERIOD` long enough to avoid it.
- Among windows closer together than `RX_TOLERANCE`, an unmatched window can make a neighbour's on-time segment look rogue. No test builds that case.
- The kd_tl change that keeps a second OVERLAP event from being lost has no test that raises two overlaps close together, and neither the 8-bit miss-count saturation nor the full-list stall of kd_bmon is exercised by a test.
- A ranging request takes its fields from the current parameters, so a commit that lands while kd_tl holds back a ranging GATE can change them under the handshake. Discovery requests freeze their fields and are not affected.
- The reference model cannot see a few internal orders (a START or zeroing table request against the next REPORTs, a CANCEL's carry), and checks those grants within the two possible outcomes. It keeps cancelled GATEs out of its expected-window list.
- `make pnr` has not completed a layout: the kd_gq run started this session was still in detailed routing with thousands of violations when the session ended, and kd_fair is not in its unit list. The gate-level check from X in Icarus has not been run. The SymbiYosys harnesses of kd_tl and kd_gq were updated for the new ports and were not run.
- The level table makes the design large: kd_fair alone synthesizes to 407,162 cells (`make synth SYN_TOP=kd_fair`), against the architecture's plan of most of the design in that table.
- When a window is placed between a REPORT's table read and its decision, the REPORT is dropped as `DROP_TOKEN` rather than `DROP_WINDOW`. The grant outcome is right; only the counter depends on pipeline timing.

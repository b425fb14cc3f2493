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

The test command is `make ci`, which runs lint, test, elab and mutants and prints the regression summary last. `bash .ci/run` installs what CI needs and runs it. Outputs go to `build/`. On a shared machine, pass `NPROC=2` (for example `make NPROC=2 test`).

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` with the waivers in `rtl/kd_lint.vlt`, and slang with `-Wextra -Werror`, over `rtl/kd_poll.f` (top `kd_top_poll`) and `rtl/kd_frame.f` (top `kd_top_frame`) |
| `make test` | builds the top-level testbench (`dv/tb`) once per build and the unit benches of kd_tl, kd_gq, kd_fair, kd_bmon, the discovery schedule, kd_map, kd_frame and kd_stat (`dv/unit`), runs every line of `dv/tests.list` and every unit bench, and ends with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) elaborates `kd_top_poll` and `kd_top_frame` and fails on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | runs the rows of `dv/mutants.tsv` for the units in `MUTANT_UNITS` |
| `make model` | runs the two Murphi models in `model/` with rumur (outside CI) |
| `make synth` | synthesizes and times the full polling build in the ASAP7 OpenROAD flow (outside CI) |
| `make pnr` | lays out each unit on its own from one config and SDC (`syn/`), because the full design is past 40,000 cells (outside CI) |

Simulation uses Verilator with `--assert`, random initial state (`--x-assign unique --x-initial unique`, `+verilator+rand+reset+2`) and the bound checkers in `dv/checkers/`. A test passes when it prints exactly one line `TEST PASSED <name>` and exits with zero.

Each line of `dv/tests.list` is one run, `<test> <seed>` on the polling build or `frame:<test> <seed>` on the framed build, optionally followed by `xfail <reason>`. The framed build is the same testbench compiled with `+define+KD_FRAMED` and `rtl/kd_frame.f` into `build/test/kd_tb_frame/`. A line that carries `xfail` is a known issue: its failure is listed but not counted. The tests of a bench that did not build count as failed, xfail or not.

`scripts/run_tests` runs `NPROC` tests at a time and prints the results in list order. A run that lasts longer than `TEST_TIMEOUT` (900 s) fails. Wall and CPU seconds of every run go to `build/test/times.txt`, longest CPU time first.

`dv/mutants.tsv` holds one-line faults planted on purpose in copies of the RTL, as deliberate test bugs. `scripts/mutant_draw` draws them, and `scripts/mutant_run` applies each to a copy of `rtl/` and runs its test (`unit:<unit>`, `<test>:<seed>` or `frame:<test>:<seed>`). A mutant is killed when its test fails. Every test that a row names first runs once without a mutant, and all of these runs go in parallel. The rows then run `NPROC / 2` at a time with two compile jobs each.

### Build and CI time

The last CI run before the framed build took 2,028 s, about half in `make test` and half in the mutant builds of the top-level testbench. Before that, Verilator grouped the generated C++ into `NPROC` large files, so a mutant build at two jobs recompiled the whole model, and the unmutated runs of the mutant table ran one after the other. The flow now works as follows:

- Verilator writes one object per source file (`--output-groups 0`), and the compile runs under the job server of `make test`, so every bench builds at once in `NPROC` slots.
- The `__Slow` files, which hold construction and initial code, are compiled at `-O0` and the rest at `-O1` as before.
- A mutant build reuses every object that its one-line change leaves alone through ccache. `make mutants` prints the hit count.
- `make ci` runs lint and elab beside the test stage.

We measured on this machine at `NPROC=2` while it was shared with synthesis and other runs (load 15 to 23 on 8 cores). CPU seconds are the figures to compare, and the wall times are longer than on a CI runner.

| step | before | now |
| --- | --- | --- |
| cold build of the top-level testbench (verilation and C++) | 401 CPU s, 30 of them in Verilator | 503 CPU s, 37 of them in Verilator |
| largest `__Slow` file | 21.7 CPU s at `-O1` | 6.5 CPU s at `-O0` |
| top-level testbench rebuilt for one mutant | every C++ file again | 1 of 194 files compiled, 193 ccache hits |
| two kd_cfg mutant rows with their `lookahead_cycle` runs and both unmutated runs | not measured | 125 s wall, 85 CPU s |

A cold build costs about a quarter more CPU time than before (on a model with 3% more C++), because each of the 188 files loads the 105 MB precompiled header. The build runs twice per CI run (both builds), while about 15 top-level mutant rebuilds now drop from a full compile to verilation, one file and the link.

CPU seconds of single polling-build tests, from `build/test/times.txt`: `steady_256` 365, `steady_16` 280, `miss_quarantine` 71, `drop_report` 48, `reset_traffic` 16, `link_add` 11 to 14, `regmap` 1. The two steady tests dominate. The test stage cannot end before `steady_256` does, about six minutes after the benches are built on an idle runner, so these two tests keep a CI run above ten minutes until they are scaled. Under the load of this machine, `steady_16` took 849 s of wall time against its 900 s time-out. The rest of the list and a full `make ci` were not timed.

## Measured results

Figures from `make test` name the test that measured them.

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| REPORT to GATE latency, 256 active links, one REPORT every 32 clocks on average, bundled pairs back to back | 96 clocks in every mode | limited 25, weighted 70 (mean 64), tiered 70 (mean 64) clocks at most | `make test` (`latency`, `latency_modes_limited`, `latency_modes_weighted`, `latency_modes_tiered`) |
| limited-mode utilization, N = 16, Gmax 125 us, g 5 us, r 0.512 us | 58.60% ± 0.5 (from the rounded values) | 58.60% granted, 56.90% used | `make test` (`util_limited`) |
| P2 utilization, N = 16, Gmax 125 us, g 5 us, r 0.512 us, one backlogged link, time scale 8 | 95.78% ± 0.5 (from the rounded values) | 95.78% granted, 93.26% used | `make test` (`util_p2`) |
| limited-mode utilization knee, RTT 100 us, g 1 us, N = 16, time scale 4 | 0.3368 ± 0.02 (equation 18 from the rounded values) | 0.3378 | `make test` (`knee_limited`) |
| weighted share over 64 cycles, mixed weights, bursty on-off sources | within 1% of the model's weighted max-min allocation | worst 0.07% (weighted), 0.24% (tiered) | `make test` (`fair_weighted`, `fair_tiered`) |
| commit landing during traffic | within two polling cycles | within one (limited, weighted), within two (tiered) | `make test` (`commit_traffic`, `reconfig_weighted`, `reconfig_tiered`) |
| first REPORT behind a commit, 256 active links | reported, no target | 74, 124 and 924 clocks for 1, 16 and 256 re-derived links, 925 for a mode change | `make test` (`commit_hold`) |
| link granted again after its REPORT is lost, `MISS_TIMEOUT` 1000 TQ | within the timeout and a cycle | 1006 to 1007 TQ after the window | `make test` (`drop_report`) |
| kd_fair latency and operation interval, 256 live links | 40 clocks, a search every 24 clocks | 36 clocks, a search every 16 to 18 clocks | `make test` (kd_fair bench) |
| worst setup slack, slow corner, kd_fair alone, before placement | no negative slack at 3.0 ns | +1.21 ns, 407,162 cells | `make synth SYN_TOP=kd_fair` |

The limited-mode and P2 sweeps of the reference paper's section IV.C, measured by `knee_limited` and `knee_p2`, against the paper's equations (19) and (23) at the carried load of links 2 to 16:

| scheme | rho offered | rho carried | measured | paper |
| --- | --- | --- | --- | --- |
| limited | 0.06 | 0.053 | 60.65% | 60.73% |
| limited | 0.14 | 0.142 | 69.52% | 69.60% |
| limited | 0.22 | 0.226 | 77.96% | 78.04% |
| limited | 0.30 | 0.298 | 85.09% | 85.17% |
| limited | 0.42 | 0.441 | 90.82% | 90.82% |
| limited | 0.51 | 0.536 | 92.37% | 92.37% |
| limited | 0.60 | 0.570 | 92.93% | 92.93% |
| P2 | 0 | 0 | 94.74% | 95.22% |
| P2 | 0.015 | 0.002 | 94.93% | 95.44% |
| P2 | 0.03 | 0.023 | 96.66% | 97.45% |
| P2 | 0.06 | 0.056 | 98.77% | 98.79% |
| P2 | 0.12 | 0.124 | 98.78% | 98.79% |
| P2 | 0.24 | 0.227 | 98.75% | 98.79% |
| P2 | 0.48 | 0.589 | 98.57% | 98.79% |

The P2 knee measures 0.050 against 0.037 from equation (22). Below it the weighted-mode cycle of the backlogged link is about 19 TQ longer than the paper's, which alone moves the threshold to 0.042, and only two points lie below the knee. `knee_p2` checks the curve above the knee against equation (23), within 0.5 points.

## Known issues

- kd_stat, kd_map and the framed build (`kd_top_frame`) are not built. kd_bmon already puts out the used quanta of every on-time segment for kd_stat, unconnected in the top.
- `ledger_binds_tiered` fails (listed as `xfail`): its stimulus does not yet make the tiered-mode ledger bind while an assured part is in the reserve, so that path of the reserve is not shown by a test. The weighted-mode reserve is (`ledger_binds`).
- A REGISTER_REQ is judged against the last discovery window placed. When the timeline places the next discovery window before the previous window's REGISTER_REQs arrive (a short `DISC_PERIOD` under long polling cycles), valid requests are dropped as `DROP_WINDOW`. The `discovery` test keeps `DISC_PERIOD` long enough to avoid it.
- Among windows closer together than `RX_TOLERANCE`, an unmatched window can make a neighbour's on-time segment look rogue. No test builds that case.
- The kd_tl change that keeps a second OVERLAP event from being lost has no test that raises two overlaps close together, and neither the 8-bit miss-count saturation nor the full-list stall of kd_bmon is exercised by a test.
- A ranging request takes its fields from the current parameters, so a commit that lands while kd_tl holds back a ranging GATE can change them under the handshake. Discovery requests freeze their fields and are not affected.
- The reference model cannot see a few internal orders (a START or zeroing table request against the next REPORTs, a CANCEL's carry), and checks those grants within the two possible outcomes. It keeps cancelled GATEs out of its expected-window list.
- `make pnr` has not completed a layout. The kd_gq run (16 entries) was stopped after two hours in detailed routing on a loaded machine, with 7,285 violations left in its second optimization pass, and kd_fair is not in the unit list yet. The gate-level check from X in Icarus has not been run. The SymbiYosys harnesses of kd_tl and kd_gq were updated for the new ports and were not run.
- The level table makes the design large: kd_fair alone synthesizes to 407,162 cells (`make synth SYN_TOP=kd_fair`), against the architecture's plan of most of the design in that table.
- Mutant row m003 (the per-link copy of an ONU's blocked bit, taken when a link entry is written) survived `rogue_block`, which blocks ONUs whose links are already bound. It is waived until a test writes a link entry for an ONU that is already blocked. Row m029 is waived as equivalent.
- When a window is placed between a REPORT's table read and its decision, the REPORT is dropped as `DROP_TOKEN` rather than `DROP_WINDOW`. The grant outcome is right; only the counter depends on pipeline timing.

# Kaltern-DBA

Kaltern-DBA is the upstream dynamic bandwidth allocation engine for one port of a 10G-EPON OLT: 256 logical links on up to 128 ONUs, one 333 MHz clock, ASAP7. REPORT records from the MAC's MPCP parser enter the block, each link's grant is sized, and the grant is placed on a round-trip-compensated receive timeline. The polling build sends one GATE record per grant to the framer, and the framed build sends one bandwidth map per frame to a framed TDM PON MAC. Software programs the block through AXI4-Lite, commits parameter changes at polling-cycle boundaries while traffic runs, and reads per-link statistics. The grant rule and the limited service scheme follow "Dynamic Bandwidth Allocation Schemes to Improve Utilization under Non-Uniform Traffic in Ethernet Passive Optical Networks" (section II, Table I, and section III).

The ports, records and registers are specified in `doc/interface.rst`. `doc/architecture.rst` describes the units, `doc/verification.rst` the test plan and `doc/design_review.rst` the review findings and what covers them. Software includes `sw/kd_regs.h`.

## Block diagram

```
             s_axil                                        irq
               |                                            ^
           kd_reg <-------------- kd_cfg ------------------+
               |                    |  commit, add and remove, drain
    s_rpt -->  kd_rpt -->  kd_alloc <-->  kd_fair
               ^    |        |
    re-poll    |    |        v
    bitmap ----+    |       kd_tl --> kd_gq --> m_gate             (polling build)
      ^             |        |   \--> kd_map --> m_map            (framed build)
      |             v        |           ^
    kd_bmon <-- s_burst      |        kd_frame (frame timer)
      |   \                  v
    kd_disc  \-----------> kd_stat <-- presented GATEs and map entries

              kd_ctx holds link and ONU context for every unit
```

## What works

Both builds share every unit except the last stage: `kd_core` holds the shared units and their wiring, and each top adds its last stage. The polling build is `kd_top_poll` (file list `rtl/kd_poll.f`) and the framed build `kd_top_frame` (`rtl/kd_frame.f`).

- REPORT intake with the state, LLID, token, window and drift checks, bytes-to-quanta conversion, drop counters, the per-link re-poll entries, the polling-cycle tracking, and the level-table requests that keep the water level in step with link state and commits.
- Limited mode `max(min(R, GMAX), MIN_GRANT)`, weighted max-min mode (the reference paper's P2 generalized to per-link weights) and tiered SLA mode (fixed, then assured, then the weighted max-min excess up to each peak, with the minimum grant for every active link). kd_fair keeps the 256-entry level table ordered by demand level with running prefix sums and finds the water level by a pipelined four-way search and a radix-16 divider. kd_alloc adds each link's remainder carry, caps every grant with the per-cycle budget ledger, and bundles grants of one ONU.
- The grant timeline of the reference paper's Table I with `GATE_LEAD`, per-ONU overheads, the shared guard for bundled links, transmit deadlines, the lookahead limit, the overlap guard, reclaim of a cancelled last window and time loads.
- Polling build: the deadline-ordered GATE queue with cancellation at the deadline, CANCEL re-polls, and withholding of the GATEs of a blocked ONU.
- Framed build: the frame timer with committed frame-length changes, placement of windows in open frames up to the lookahead, splitting of a window at a frame end with the start overhead paid again, 256 windows per map, and kd_map's window store of 512 parts that sends each frame's map `MAP_LEAD` before the frame starts, with late maps counted and REGISTER and DEREGISTER records at the end of a map.
- The burst monitor: a 512-entry expected-window list merged with the `s_burst` segments, on-time, early, late, missing and rogue outcomes, retirement of every window with a RETIRE re-poll, miss counts and quarantine, and the rogue-ONU alarm with a block that software clears.
- Statistics: per-link granted, used and wasted quanta in 48-bit counters read with a snapshot or read-and-clear command, the polling cycle time (last, minimum, maximum, count) and the granted and used utilization over a software-set interval.
- Shadow and active global parameters, link and ONU tables in two banks, commits with every validation check, epochs, re-derivation of the level table at the commit point, and no grant computed from mixed values.
- Link add through REGISTER, ranging GATE and REGISTER_ACK with retries and random backoff, reranging of quarantined links, link removal through drain and DEREGISTER, discovery windows with collision backoff, and the registration FIFO for REGISTER_REQ records.
- Interrupts, an event FIFO and 36 counters.

## Building and testing

The test command is `make ci`. It runs `make test` with `make lint`, `make elab` and `make formal` beside it, then `make mutants`, and prints the regression summary last. `bash .ci/run` installs what CI needs and runs it. Outputs go to `build/`. On a shared machine, pass `NPROC=2` (for example `make NPROC=2 test`).

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` with the waivers in `rtl/kd_lint.vlt`, and slang with `-Wextra -Werror`, over `rtl/kd_poll.f` (top `kd_top_poll`) and `rtl/kd_frame.f` (top `kd_top_frame`) |
| `make test` | builds the top-level testbench (`dv/tb`) once per build and the unit benches of kd_tl, kd_gq, kd_fair, kd_bmon, the discovery schedule, kd_map, kd_frame and kd_stat (`dv/unit`), runs every line of `dv/tests.list` and every unit bench, and ends with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) elaborates `kd_top_poll` and `kd_top_frame` and fails on any latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of kd_gq and kd_tl with 4 links (`formal/`) |
| `make mutants` | runs the rows of `dv/mutants.tsv` for the units in `MUTANT_UNITS` |
| `make coverage` | line, branch and cover-point coverage of the whole list (outside CI, see Known issues) |
| `make model` | runs the two Murphi models in `model/` with rumur (outside CI) |
| `make synth` | synthesizes and times the full polling build in the ASAP7 OpenROAD flow (outside CI) |
| `make pnr` | lays out each unit on its own from one config and SDC (`syn/`), because the full design is past 40,000 cells (outside CI) |

Simulation uses Verilator with `--assert`, random initial state (`--x-assign unique --x-initial unique`, `+verilator+rand+reset+2`) and the bound checkers in `dv/checkers/`. A test passes when it prints exactly one line `TEST PASSED <name>` and exits with zero.

Each line of `dv/tests.list` is one run, `<test> <seed>` on the polling build or `frame:<test> <seed>` on the framed build, optionally followed by `xfail <reason>`. The framed build is the same testbench compiled with `+define+KD_FRAMED` and `rtl/kd_frame.f`. A line that carries `xfail` is a known issue: its failure is listed but not counted. The tests of a bench that did not build count as failed, xfail or not. `scripts/run_tests` runs `NPROC` tests at a time, prints the results in list order, fails a run that lasts longer than `TEST_TIMEOUT` (900 s), and writes every run's wall and CPU seconds to `build/test/times.txt`.

`dv/mutants.tsv` holds one-line faults planted on purpose in copies of the RTL, as deliberate test bugs. `scripts/mutant_draw` draws them, and `scripts/mutant_run` applies each to a copy of `rtl/` and runs its test (`unit:<unit>`, `<test>:<seed>` or `frame:<test>:<seed>`). A mutant is killed when its test fails. Mutant builds reuse the unchanged objects through ccache, because Verilator writes one object per source file.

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
| worst setup slack, slow corner, full polling build before placement (design as it stood before kd_stat was added) | no negative slack at 3.0 ns | +0.765 ns (input `mpcp_load` to `s_burst_tready`), +1.036 ns register to register, 763,511 cells, 28 macros | `make synth` |
| worst setup slack, slow corner, kd_map alone, before placement | no negative slack at 3.0 ns | +0.867 ns, 16,907 cells, 16 register-file macros | `make synth SYN_TOP=kd_map` |
| framed build, REPORT to the map that carries its window, 16 links, `FRAME_LEN` 2048 TQ, `MAP_LEAD` 1064 TQ | reported, no target | header: mean 10,867, max 73,282 clocks; entry: mean 10,875, max 73,285 clocks | `make test` (`frame:steady_16`) |
| framed build, REPORT to the map that carries its window, 256 links, `FRAME_LEN` 1024 TQ, `MAP_LEAD` 240 TQ, time scale 32 | reported, no target | header: mean 14,163, max 25,223 clocks; entry: mean 14,224, max 25,319 clocks | `make test` (`frame:steady_256`) |
| block's own utilization figure (`UTIL_GRANTED` over `UTIL_INTERVAL`, three cycles) against the scoreboard | equal within one window per interval end | 58.60% against 58.60% (limited), 95.78% against 95.78% (P2), edge 0 | `make test` (`util_limited`, `util_p2`) |
| per-link granted, used and wasted counters after random traffic with misses, early and late bursts | equal to the model | equal on 24 links, granted = used + wasted on every link | `make test` (`stat_counters`, `stat_read_clear`) |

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

- `ledger_binds_tiered` fails (listed as `xfail`): its stimulus does not yet make the tiered-mode ledger bind while an assured part is in the reserve, so that path of the reserve is not shown by a test. The weighted-mode reserve is (`ledger_binds`).
- CI is far past the ten-minute aim. The last `bash .ci/run` on a clean clone with an empty HOME took 38 minutes on this 8-core machine, and the test runs alone add up to 5,850 CPU seconds (`build/test/times.txt` of the last full run), led by `steady_256` (431 s), `steady_16` (297 s), the fairness tests, `util_limited` and `ledger_binds`, none of which has been scaled down further. In the framed build ranging takes at least one frame per link, so the framed `steady_256` spends most of its run bringing up its 256 links.
- `make coverage` is not part of CI. A full run takes longer than the half hour that CI aims at on two cores, and it has not run over the whole list: on 36 of the list's lines and the unit benches, before the framed build was joined, lines were 98.9% and branches 97.8% over all RTL, kd_disc was below 90% (lines 92.0%, branches 88.8%, in the waits of the ranging sequence) and 15 of 74 cover points were not hit.
- The full-size `make synth` ran on the polling build as it stood before kd_stat, kd_frame and kd_map were added. The framed build has not been synthesized whole, and the flow flattens the design, so only registers can be given per unit (kd_fair 28,505, kd_alloc 10,585, kd_ctx 10,127, kd_rpt 7,220, kd_gq 7,050, kd_reg 5,251, kd_bmon 4,059, kd_tl 1,236, kd_disc 1,190, kd_cfg 1,086).
- `make pnr` has not completed a layout. The kd_gq run (16 entries) was stopped after two hours in detailed routing with 7,285 violations left, and kd_fair, kd_stat, kd_map and kd_frame are not in the unit list. The gate-level check from X in Icarus has not been run.
- The kd_tl proof is bounded at 16 steps, which hold two whole placements. An overlap against a window restored by a reclaim after a third placement is left to simulation. The kd_gq proof is unbounded.
- After a time load the new timeline does not avoid windows of a map or GATE presented before the load. They cannot meet new windows when the load keeps time or moves it forward, except a discovery or ranging window that ran past its frame end, or after `FRAME_LEN` was shortened (review finding DR-21).
- In the framed build kd_tl walks the frame grid one frame per three clocks, so after a discovery window that ran past hundreds of short frames the next placement takes hundreds of clocks.
- A REGISTER_REQ is judged against the last discovery window placed. When the timeline places the next discovery window before the previous window's REGISTER_REQs arrive (a short `DISC_PERIOD` under long polling cycles), valid requests are dropped as `DROP_WINDOW`. The `discovery` test keeps `DISC_PERIOD` long enough to avoid it.
- Among windows closer together than `RX_TOLERANCE`, an unmatched window can make a neighbour's on-time segment look rogue. No test builds that case.
- No test raises two OVERLAP events close together, and neither the 8-bit miss-count saturation nor the full-list stall of kd_bmon is exercised by a test. The 48-bit statistics counters reach saturation only in the kd_stat bench (2^24 + 2 updates of the largest grant), because the top-level tests cannot reach 2^48 quanta, and no polling cycle opened by a re-poll has been timed against the model.
- A ranging request takes its fields from the current parameters, so a commit that lands while kd_tl holds back a ranging GATE can change them under the handshake. Discovery requests freeze their fields and are not affected.
- The reference model cannot see a few internal orders (a START or zeroing table request against the next REPORTs, a CANCEL's carry), and checks those grants within the two possible outcomes. It keeps cancelled GATEs out of its expected-window list.
- Row m029 of the mutant table is waived as equivalent.
- When a window is placed between a REPORT's table read and its decision, the REPORT is dropped as `DROP_TOKEN` rather than `DROP_WINDOW`. The grant outcome is right; only the counter depends on pipeline timing.

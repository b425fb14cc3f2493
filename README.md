# Kaltern-DBA

Kaltern-DBA is the upstream dynamic bandwidth allocation engine for one port of a 10G-EPON OLT, with 256 logical links on up to 128 ONUs, one 333 MHz clock and ASAP7. REPORT records from the MAC's MPCP parser enter the block, each link's grant is sized, and the grant is placed on a round-trip-compensated receive timeline. The polling build sends one GATE record per grant to the framer, and the framed build sends one bandwidth map per frame to a framed TDM PON MAC. Software programs the block through AXI4-Lite, commits parameter changes at polling-cycle boundaries while traffic runs, and reads per-link statistics. The grant rule and the limited service scheme follow "Dynamic Bandwidth Allocation Schemes to Improve Utilization under Non-Uniform Traffic in Ethernet Passive Optical Networks" (section II, Table I, and section III).

The ports, records and registers are specified in `doc/interface.rst`. `doc/architecture.rst` describes the units, `doc/verification.rst` the testbench and test plan, and `doc/design_review.rst` the review findings and what covers them. Software includes `sw/kd_regs.h`.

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

## Features

Both builds share every unit except the last stage. `kd_core` holds the shared units and their wiring. The polling build is `kd_top_poll` (file list `rtl/kd_poll.f`) and the framed build `kd_top_frame` (`rtl/kd_frame.f`).

- REPORT intake with state, LLID, token, window and drift checks, `CTRL.ENABLE` judged at each REPORT's transfer, bytes-to-quanta conversion, drop counters, per-link re-poll entries and polling-cycle tracking.
- Limited mode `max(min(R, GMAX), MIN_GRANT)`, weighted max-min mode (the reference paper's P2 generalized to per-link weights) and tiered SLA mode (fixed, then assured, then the weighted max-min excess up to each peak, with the minimum grant for every active link).
- A 256-entry level table ordered by demand level with running prefix sums, searched four ways per step, with each link's remainder and the quanta the ledger trims from its share carried, and every grant capped by the per-cycle budget ledger.
- The grant timeline of the reference paper's Table I with per-ONU overheads, one guard for bundled links of one ONU, transmit deadlines, the lookahead limit, the overlap guard, the spacing bound the burst monitor relies on, reclaim of a cancelled last window, and time loads that keep SEI's distance ahead of `now`.
- Polling build: the deadline-ordered GATE queue with cancellation at the deadline and withholding of a blocked ONU's GATEs.
- Framed build: the frame timer with committed frame-length changes, placement up to the lookahead with the frame found in at most 100 clocks, splitting at frame ends, 256 windows per map, and a 512-part window store that sends each map `MAP_LEAD` before its frame.
- Burst monitoring against a 512-entry expected-window list, each window judged with the `RX_TOLERANCE` of its placement, with on-time, early, late, missing and rogue outcomes, miss counts, quarantine and reranging, and the rogue-ONU alarm with a block that software clears.
- Per-link granted, used and wasted quanta in 48-bit counters, the polling cycle time and the granted and used utilization over a software-set interval.
- Shadow and active parameters, link and ONU tables in two banks, commits with every validation check, and re-derivation at the commit point of only the level-table entries whose key changes.
- Link add through ranging with retries and random backoff, link removal through drain and DEREGISTER, and discovery windows with collision backoff and up to eight open windows.
- Interrupts, an event FIFO and 36 counters.

## Building and testing

The test command is `make ci`, and `bash .ci/run` installs what CI needs and runs it. Outputs go to `build/`. `NPROC` sets the number of parallel jobs.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` with the waivers in `rtl/kd_lint.vlt`, and slang with `-Wextra -Werror`, over both builds |
| `make test` | builds the top-level testbench (`dv/tb`) once per build and the unit benches of kd_tl, kd_gq, kd_fair, kd_bmon, kd_disc_win, kd_disc_range, kd_map, kd_frame and kd_stat (`dv/unit`) with coverage, runs every line of `dv/tests.list` and every unit bench, and ends with `N passed, N failed` |
| `make coverage` | judges the coverage data of the passing runs: at least 90% of the RTL's lines and branches, and every cover point of the checkers hit or waived in `dv/coverage_waivers.txt` (`COV_REUSE=1` reuses the last `make test`) |
| `make elab` | Yosys (`read_slang`) elaborates both tops and fails on any latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs by k-induction with 4 links on 2 ONUs (`formal/`): kd_gq with Yices at depth 6, bundle followers and the follower deadline rule included, kd_tl with Bitwuzla, and a cover of each |
| `make mutants` | runs the rows of `dv/mutants.tsv` for the units in `MUTANT_UNITS` against the verdicts of the last `make test` |
| `make ci` | `make test` with lint, elab and formal beside it, then `make coverage COV_REUSE=1` and `make mutants`, and a table of wall and CPU seconds per target |
| `make model` | the two Murphi models in `model/` with rumur (outside CI) |
| `make synth` | synthesizes and times one top or unit at full size in the ASAP7 OpenROAD flow, `SYN_TOP=kd_top_poll` by default (outside CI) |
| `make pnr` | lays out each unit on its own from one config and SDC (`syn/`), because the full design is past 40,000 cells (outside CI) |
| `make gls` | synthesizes a reduced polling build, checks in Icarus that it leaves reset from X with every control output known, and runs one top-level test on the netlist (outside CI) |

Simulation uses Verilator with `--assert`, random initial state and the bound checkers in `dv/checkers/`. A test passes when it prints exactly one line `TEST PASSED <name>` and exits with zero. Each line of `dv/tests.list` is `<test> <seed>` on the polling build or `frame:<test> <seed>` on the framed build, or `unit:<bench> <seed>` for a unit bench at a further seed, optionally followed by `xfail <reason>`, which marks a known issue whose failure is listed but not counted. `scripts/run_tests` runs `NPROC` tests at a time and fails a run longer than `TEST_TIMEOUT` (900 s).

## Measured results

| figure | target | measured | measured by |
| --- | --- | --- | --- |
| REPORT to GATE latency, 256 active links, one REPORT every 32 clocks on average, bundled pairs back to back | 96 clocks in every mode | limited 25, weighted 69 (mean 64), tiered 70 (mean 64) clocks at most | `make test` (`latency`, `latency_modes_limited`, `latency_modes_weighted`, `latency_modes_tiered`) |
| limited-mode utilization, N = 16, Gmax 125 us, g 5 us, r 0.512 us, time scale 8 | 58.68% ± 0.5 (from the rounded values) | 58.68% granted, 55.23% used | `make test` (`util_limited`) |
| P2 utilization, same set-up, one backlogged link, time scale 16 | 95.69% ± 0.5 (from the rounded values) | 95.69% granted, 92.95% used | `make test` (`util_p2`) |
| limited-mode utilization knee, RTT 100 us, g 1 us, N = 16, time scale 8 | 0.3365 ± 0.02 (equation 18 from the rounded values) | 0.3399 | `make test` (`knee_limited`) |
| weighted share over 64 cycles, mixed weights, bursty on-off sources, time scale 128 | within 1% of the model's weighted max-min allocation | worst 0.498% (weighted), 0.829% (tiered) | `make test` (`fair_weighted`, `fair_tiered`) |
| weighted share over 64 cycles, every link backlogged so that the ledger trims a share in every cycle: three links of weight 7 at `CYCLE_BUDGET` 100, sixteen of weights 40 to 255 at 1200 in weighted and in tiered mode | within 1% of the weighted max-min allocation, computed by the test | worst 0.031%, 0.083% and 0.117% | `make test` (`fair_trim_equal`, `fair_trim_weighted`, `fair_trim_tiered`) |
| commit landing during traffic | within two polling cycles | within one (limited, weighted), within two (tiered) | `make test` (`commit_traffic`, `reconfig_weighted`, `reconfig_tiered`) |
| first REPORT behind a commit, 256 active links | reported, no target | 74, 124 and 919 clocks for 1, 16 and 256 re-derived links, 69 for a mode change that alters no key | `make test` (`commit_hold`) |
| REPORT to GATE latency during a commit, 256 active links | 96 clocks | limited 29 clocks at most for 1, 16 and 256 changed links and with no key changed; weighted and tiered 74 and 74 for one changed link, 124 and 124 for 16, 916 and 919 for 256, 70 and 69 with no key changed, and 866 for a change into tiered mode with 239 keys changed | `make test` (`commit_latency`) |
| link granted again after its REPORT is lost, `MISS_TIMEOUT` 1000 TQ | within the timeout and a cycle | 1006 to 1007 TQ after the window | `make test` (`drop_report`) |
| kd_fair latency and operation interval, 256 live links | 40 clocks, a search every 24 clocks | 36 clocks, a search every 16 to 18 clocks | `make test` (kd_fair bench) |
| framed placement, frame search behind a long window | at most `KD_TL_SEARCH_MAX` (100) clocks | at most 98 clocks. A grant behind a discovery window over 210 frames of 1024 TQ reached kd_map 34 clocks after its request, 50 with a frame-length change on the way. At 256 links, 248 REPORTs were taken behind a window of 128 frames, one every 32 clocks, with no `s_rpt` wait | `make test` (kd_frame bench, `frame:long_window`) |
| REGISTER_REQ matching with open discovery windows, `DISC_PERIOD` shorter than a polling cycle | every valid request taken | every request at the edges of the open windows judged as specified, every ONU's REGISTER_REQ registered and none counted as `DROP_WINDOW`, discovery GATEs at most 54,000 TQ apart after collisions | `make test` (kd_disc_win bench, `disc_overlap_windows`, `disc_overlap_windows_256`) |
| spacing bound, ten and sixteen idle links of one ONU beside another ONU, bursts 6 to 8 TQ off, a lost follower every other round | every on-time burst `BURST_OK`, every lost one `BURST_MISS`, no rogue alarm | `BURST_OK` equal to the bursts sent, `BURST_MISS` to those lost, no ROGUE, no ONU blocked, bundles ended by the bound in both builds | `make test` (kd_tl and kd_frame benches, `bmon_spacing`, `frame:bmon_spacing`) |
| restart with a pending RETIRE on each of 256 links, weighted mode | every active link granted within two polling cycles | every link granted within one cycle of the intake's own numbering | `make test` (`restart_repolls`) |
| REPORT to GATE latency after the same restart with silent links, one REPORT every 32 clocks | 96 clocks | 3,116 clocks at most (mean 440) for the 17 REPORTs taken during the 4,132-clock release, 274 (mean 267) for the next 173 until 2,942 clocks after it, then 76 (mean 54) | `make test` (`restart_latency`, xfail) |
| burst monitor, 8-bit miss count and full list | as specified | count held at 255 after 300 misses with the link ACTIVE, list held 512 windows with none lost or duplicated, traffic resumed | `make test` (`miss_saturation`, `bmon_list_full`, kd_bmon bench) |
| framed build, REPORT to the map that carries its window, 16 links, `FRAME_LEN` 1024 TQ, `MAP_LEAD` 514 TQ | reported, no target | header mean 6,242 and max 50,168 clocks, entry mean 6,253 and max 50,171 clocks | `make test` (`frame:steady_16`) |
| framed build, same at 256 links, `MAP_LEAD` 240 TQ | reported, no target | header mean 14,139 and max 25,223 clocks, entry mean 14,199 and max 25,255 clocks | `make test` (`frame:steady_256`) |
| block's own utilization (`UTIL_GRANTED` over `UTIL_INTERVAL`) against the scoreboard | equal within one window per interval end | 58.68% against 58.68% (limited), 95.69% against 95.69% (P2) | `make test` (`util_limited`, `util_p2`) |
| per-link granted, used and wasted counters after traffic with faults | equal to the model | equal on 24 links, granted = used + wasted on every link | `make test` (`stat_counters`, `stat_read_clear`) |
| worst setup slack, slow corner, full polling build before placement, RTL before the frame-timer start sum, the placement-clock `RTT_MAX` of discovery windows, the reclaim ageing, the write-frame floor of kd_tl_part, the discovery-window term of kd_bmon and the mends DR-52 to DR-61 | no negative slack at 3.0 ns | +0.501 ns (input `mpcp_load` to kd_stat's utilization end register), +0.962 ns register to register (kd_bmon list tail to its collision register), +0.845 ns to outputs, 807,878 cells, 44 macros, 113,037 µm² | `make synth` |
| worst setup slack, slow corner, full framed build before placement, same RTL | no negative slack at 3.0 ns | +0.556 ns (input `mpcp_load` to kd_stat's utilization end register), +0.771 ns register to register (kd_fair slot operation to its table source register), +0.896 ns to outputs, 761,993 cells, 58 macros, 111,281 µm² | `make synth SYN_TOP=kd_top_frame` |
| layout of kd_frame, default parameters | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | 3,466 nets routed, 0 violations, setup +490.8 ps (WC) and +842.4 ps (BC), hold +78.2 ps (WC) and +42.4 ps (BC), 3,214 cells, 395.5 µm² | `make pnr PNR_UNITS=kd_frame` |
| layout of kd_ctx, 64 links, 32 ONUs, RAM flop limit 1,024 bits | as above | 31,558 nets routed, 0 violations, setup +129.5 ps (WC) and +661.6 ps (BC), hold +60.3 ps (WC) and +12.9 ps (BC), 30,512 cells, 6 macros, 11,788.1 µm² | `make pnr PNR_UNITS=kd_ctx` |
| layout of kd_cfg, 128 links, 64 ONUs | as above | 13,695 nets routed, 0 violations, setup +109.4 ps (WC) and +660.0 ps (BC), hold +65.1 ps (WC) and +31.5 ps (BC), 12,451 cells, 1,492.6 µm² | `make pnr PNR_UNITS=kd_cfg` |
| layout of kd_map, 128-window store | as above | 18,211 nets routed, 0 violations, setup +676.6 ps (WC) and +926.6 ps (BC), hold +69.7 ps (WC) and +26.8 ps (BC), 17,762 cells, 4 macros, 3,484.6 µm² | `make pnr PNR_UNITS=kd_map` |
| layout of kd_gq, 16 entries | as above | 27,851 nets routed, 0 violations, setup +585.7 ps (WC) and +936.3 ps (BC), hold +66.1 ps (WC) and +36.6 ps (BC), 27,684 cells, 3,995.7 µm² | `make pnr PNR_UNITS=kd_gq` |
| layout of kd_stat, 128 links | as above | 11,627 nets routed, 0 violations, setup +941.9 ps (WC) and +1,570.5 ps (BC), hold +62.0 ps (WC) and +16.6 ps (BC), 11,256 cells, 6 macros, 3,211.9 µm² | `make pnr PNR_UNITS=kd_stat` |
| layout of kd_tl, default parameters | as above | 21,119 nets routed, 0 violations, setup +722.1 ps (WC) and +956.8 ps (BC), hold +48.6 ps (WC) and +32.7 ps (BC), 20,390 cells, 2,674.8 µm² | `make pnr PNR_UNITS=kd_tl` |
| layout of kd_disc, 128 links | as above | 19,907 nets routed, 0 violations, setup +355.3 ps (WC) and +754.4 ps (BC), hold +45.6 ps (WC) and +33.0 ps (BC), 18,590 cells, 2,350.8 µm² | `make pnr PNR_UNITS=kd_disc` |
| layout of kd_rpt, 32 links | as above | 32,895 nets routed, 0 violations, setup +516.1 ps (WC) and +935.1 ps (BC), hold +64.6 ps (WC) and +27.6 ps (BC), 31,967 cells, 4,201.7 µm² | `make pnr PNR_UNITS=kd_rpt` |
| layout of kd_alloc, 32 links | as above | 39,976 nets routed, 0 violations, setup +917.0 ps (WC) and +1,555.8 ps (BC), hold +73.6 ps (WC) and +29.9 ps (BC), 39,793 cells, 5,781.2 µm² | `make pnr PNR_UNITS=kd_alloc` |
| layout of kd_bmon, 32 links, 64-window list, RTL before discovery windows left the same-ONU term (DR-51) | as above | 34,000 nets routed, 0 violations, setup +570.1 ps (WC) and +880.6 ps (BC), hold +76.0 ps (WC) and +29.0 ps (BC), 33,398 cells, 3 macros, 5,144.6 µm² | `make pnr PNR_UNITS=kd_bmon` |
| gate-level check, polling build at 32 links, 16 ONUs, 8 GATE entries, present RTL | every control output known after reset from X, `link_add` passes | `gls_reset` passed in Icarus, `link_add` 1 passed on the netlist in Verilator, 378,792 cells, 32 macros | `make gls` |

The limited-mode and P2 sweeps of the reference paper's section IV.C, measured by `knee_limited` and `knee_p2` in `make test`, against the paper's equations (19) and (23) at the carried load of links 2 to 16:

| scheme | rho offered | rho carried | measured | paper |
| --- | --- | --- | --- | --- |
| limited | 0.06 | 0.031 | 58.27% | 58.55% |
| limited | 0.14 | 0.150 | 70.16% | 70.44% |
| limited | 0.22 | 0.239 | 79.08% | 79.36% |
| limited | 0.30 | 0.293 | 84.47% | 84.75% |
| limited | 0.42 | 0.451 | 90.99% | 90.99% |
| limited | 0.51 | 0.538 | 92.42% | 92.42% |
| limited | 0.60 | 0.565 | 92.85% | 92.85% |
| P2 | 0 | 0 | 94.68% | 95.22% |
| P2 | 0.015 | 0.021 | 96.62% | 97.26% |
| P2 | 0.03 | 0.029 | 97.45% | 97.94% |
| P2 | 0.06 | 0.061 | 98.76% | 98.79% |
| P2 | 0.12 | 0.107 | 98.73% | 98.79% |
| P2 | 0.24 | 0.219 | 98.69% | 98.79% |
| P2 | 0.48 | 0.706 | 98.79% | 98.79% |

The P2 knee measures 0.043 against 0.037 from equation (22), from only two points below it. Below the knee the weighted-mode cycle of the backlogged link is about 19 TQ longer than the paper's, which alone moves the threshold to 0.042.

Sizes of the units, each synthesized alone at full size (256 links, 128 ONUs) with `make synth SYN_TOP=<unit>`, slow corner, before placement. The kd_rpt, kd_tl, kd_ctx, kd_alloc, kd_gq, kd_disc, kd_cfg and kd_bmon rows are from the present RTL, and the other rows from RTL of their units before the last read-through, which changed comments, names and a few dead signals. The kd_frame row also predates the start sum taken from the shadow registers in the swap clock, which adds a 32-bit adder and a multiplexer in front of that sum's register. kd_fair was synthesized with its submodules kept (`SYN_HIER=1`), with its worst path from `u_search` to `s_op_ready` and +1.411 ns register to register, and the architecture notes (Synthesis) break it down.

| unit | cells | macros | area (µm²) | worst setup slack (ns) |
| --- | --- | --- | --- | --- |
| kd_reg | 43,503 | 0 | 5,523 | +0.660 |
| kd_ctx | 83,495 | 16 | 16,964 | +0.411 |
| kd_rpt | 76,273 | 0 | 9,026 | +0.496 |
| kd_fair | 438,686 | 2 | 50,854 | +1.031 |
| kd_alloc | 67,274 | 0 | 9,588 | +0.851 |
| kd_tl | 19,231 | 0 | 2,523 | +0.890 |
| kd_gq | 53,881 | 0 | 7,432 | +0.969 |
| kd_map | 16,891 | 16 | 6,658 | +0.867 |
| kd_frame | 2,793 | 0 | 356 | +0.732 |
| kd_disc | 17,662 | 0 | 2,294 | +0.531 |
| kd_bmon | 57,270 | 14 | 10,966 | +0.750 |
| kd_cfg | 13,150 | 0 | 1,628 | +0.477 |
| kd_stat | 12,498 | 12 | 4,988 | +1.158 |

## Known issues

- CI does not always fit its two-core budget on this machine. `bash .ci/run` on a clean clone of a2f56de (the present RTL and tests) with an empty HOME passed every target on eight idle cores in 1,569 s (`make ci`, 10,722 CPU s; `make test` 128 passed, 0 failed, 4 xfail; coverage lines 99.9%, branches 99.6%, 106 of 108 cover points hit and 2 waived; mutants 38 of 39 killed, m029 waived), and pinned to two cores it passed in 5,848 s, 7.5 minutes beyond the 90-minute limit and inside the 120-minute stop. Two days earlier 5ca1119, with the RTL before the DRAINING check and without `drain_reenable` (about 35 CPU s in both builds), took 5,182 s on two cores, and f472e23 took 8,264 s, so the machine's speed decides the two-core run more than the tests do. The long tests (`frame:long_window`, `frame:steady_256`, `steady_256`) and the mutant builds are where to cut; nothing was cut here.
- In weighted and tiered mode, a REPORT held at a commit that re-derives more than about six links misses the 96-clock target (124 clocks for 16 links, 916 and 919 for 256 in `commit_latency`), because the intake and kd_fair take about 3.4 clocks per re-derived link. Limited mode meets it at every commit size.
- After a restart with a RETIRE pending on each of 256 links, REPORTs wait behind the re-polls of unserved links and miss the 96-clock target (3,116 clocks during the release, 274 just after it, in `restart_latency`, xfail), because the specification serves those re-polls first.
- A variant that sent the re-derivation table requests back to back failed `ledger_binds_tiered` and `reconfig_weighted`, and a rebuilt variant passed both, so the cause is not known. The product does not use that variant.
- `frame:time_load_presented` is xfail after three attempts, because its stimulus finds no moment for its second load with the ranging window in flight behind a shortened `FRAME_LEN`. That case of DR-21 is shown only in the kd_frame bench.
- `c_window_deferred` is waived without being shown unreachable, because only a REPORT decided four clocks late after a window re-read could meet it. `c_place_at_load` is waived as unreachable from the ports.
- `knee_limited` at time scale 8 rests on the delay it measures in every run, because only scales up to 4 keep the a-priori bound.
- `make pnr` has passed kd_map, kd_stat, kd_bmon, kd_frame, kd_cfg, kd_disc, kd_alloc, kd_gq, kd_rpt, kd_tl and kd_ctx (kd_bmon on RTL before DR-51). kd_reg and kd_fair have no finished layout, because each detailed route needs 16 GB or more and could not run beside the others: kd_reg was stopped in its second iteration with 7,015 violations after the first (2,820 of them M2 end-of-line keep-out, 16.2 GB) and kd_fair reached global routing only.
- Both whole builds meet 3.0 ns only before placement, on RTL before the frame-timer start sum, the placement-clock `RTT_MAX`, the reclaim ageing, the write-frame floor and the burst monitor's discovery-window term (DR-43 to DR-48, DR-51) and the mends DR-52 to DR-61, because neither whole build is placed. The units those mends changed were synthesized again alone (see the table above).
- `make gls` runs the reset check and one test on a netlist of 32 links and 16 ONUs with cells rewritten as assignments, on the present RTL, because the full netlist and the vendor cell models exceed the memory of the simulators.
- After a commit that lowers `RX_TOLERANCE`, a REPORT near the edge of a window placed before it can count `DROP_WINDOW` while its burst is judged on time with the window's own tolerance, as the specification states.
- A GATE that waits at a full expected-window list keeps its start, so a long wait ends in a cancellation at its deadline (`bmon_list_full`).
- The 48-bit statistics counters saturate only in the kd_stat bench, because the top-level tests cannot reach 2^48 quanta.
- The reference model checks a few grants within two outcomes, because it cannot see some internal orders (a START or zeroing table request against the next REPORTs, a CANCEL's carry), and it keeps cancelled GATEs out of its expected-window list.
- A re-poll release that a fall of `CTRL.ENABLE`, a time load, a commit, an ONU block, a zeroing table request or a cancelled GATE cuts short is checked in the model's own order with every re-poll first, which is exact only while those re-polls carry no demand.
- No port shows a commit's swap clock in the tests, so the scoreboard bounds it by the `COMMIT_STATUS` reads on either side and judges a window whose placement interval meets that bound with the values of both epochs. Discovery and ranging windows, whose requests carry no epoch the model knows, keep every epoch whose span meets their interval.
- Quanta that the ledger trims stay owed in the link's carry, up to 255 TQ. After a transient (links coming up in weighted or tiered mode, a mode change, a demand step) several links can hold owed quanta, which never drain while every link is backlogged, because each cycle's shares then exceed `X` by the owed total and the ledger trims the last links served. Where the owed quanta change hands inside 64 cycles, a link whose share is below about 400 TQ a cycle can end more than 1% off its weighted max-min share. `fair_weighted`, `fair_tiered` and the `fair_trim_*` tests bring their links up in limited mode and commit the mode, so they measure the steady state without start-up debts. A link whose share reaches its demand keeps no carry, so a quantum trimmed from it is not owed (its queue reports it again).
- A REGISTER or DEREGISTER record that waits for room in a full GATE queue across a time load keeps a deadline from before the load, so the ranging GATE placed after the load can be sent before its REGISTER and the attempt fails and is retried after a backoff. It was shown in a simulation of kd_tl with kd_gq and has no test.
- After a time load kd_bmon ignores a segment that matches no window and begins before the first window placed after the load, and only a later segment that is not ignored ends this check. If the PON stays quiet for 2^31 TQ after that window, the wrap-safe compare turns and every unmatched segment is ignored for up to another 2^31 TQ, with no ROGUE count and no ONU block. It was shown in a simulation of kd_bmon alone and has no test.
- kd_stat drops a finished UTIL interval when a time load or a write of `UTIL_INTERVAL` comes one or two clocks after its end, or a stop one clock after it. It takes `CNT_CLEAR` and the rise of `CTRL.ENABLE` one clock late for the cycle statistics, so a polling cycle opened in that clock still counts, and a cycle longer than 2^32 TQ wraps in `CYCLE_LAST`. These were shown in a simulation of kd_stat alone and have no test.
- The specification does not say how a ranging attempt ends when a commit removes its link. The block sends nothing more for it and drains the link, and the reference model ends the attempt at its time-out with no retry, DEREGISTER or event. The model also moves a QUARANTINED link to RANGING while `CTRL.ENABLE` is 0, although no reranging starts then; `leave_disabled` keeps the ranging unit busy in that wait to stay clear of it.
- A finished drain that kd_disc does not take in the clock of a rise of `CTRL.ENABLE` waits until its link's START re-poll from the rise has been served, because a pending re-poll withdraws the request. With many links its DEREGISTER can follow the rise by several hundred clocks. This is estimated by reading and was not measured.
- A valid REGISTER_ACK that arrives while `CTRL.ENABLE` is 0 completes ranging only at the rise, so the link reads RANGING until then (`range_ack_disabled` and its framed line, xfail). If a commit removes the link in that wait, the link drains without `RANGE_OK` or a RANGED event, which was shown in a simulation of kd_disc_range alone. A ranging attempt whose link waits for the context port when `CTRL.ENABLE` falls still starts once the port is free, also shown only in kd_disc_range alone, with no test.
- A GATE cancellation that reaches kd_tl in the clock of a time load is not reclaimed, so the time carried across the load still counts the cancelled window and the timeline stays idle for that long. It was found by reading.
- kd_tl forgets a bundle's tail with the `GATE_LEAD` of the current epoch, not the request's, and gives a follower placed after its leader was presented the current `MAC_MARGIN`, not the leader's. After a commit that changes either value a request in flight can be placed as a leader where its own values allow a follower, or queued in another order. kd_gq judges every follower with its leader's margin. Both were found by reading and have no test.
- The reference model fails a ranging attempt at a time load from the clock its REGISTER record is presented, while the block fails it only once the timeline has taken the ranging window's request. No test loads between the two.
- The kd_gq proof assumes kd_tl's contract that a follower's presented-leader bit is set exactly when its leader has been presented. `range_rtt_race` passes with either the ranging or the intake mend of DR-52 and DR-53 alone, so the intake's own ordering is shown by `start_rtt_race`. The framed build ranges one link per map, so `range_ctx_congest` runs on the polling build only.
- `latency_modes` sends REPORTs 16 clocks apart in bursts, so its traffic lies outside the specified average over every 64 clocks, and its 96-clock check asserts more than the specification promises. It passes.
- The kd_gq unit bench ignores `+SEED`, and the kd_tl bench fails at Verilator seed 2 (a link 6 window placed before the model's rule, then `a_load_order_announced`) on the RTL before this change as well. CI runs both at their fixed seed, and the kd_tl failure has not been investigated.
- No test makes a leader's deadline decide a bundle, so the deadline check with the leader's placement `MAC_MARGIN` has not been seen to fail.
- The reference model decides the request held at a commit again with the new values, but not a REPORT that it dropped at `s_rpt` between the commit point and the landing, which the block decides with the new values.
- `reconfig_tiered` fails at seeds 5 and 6, which are not in the test list, on the present RTL and on the RTL before the DRAINING check alike: seed 5 with a ranging GATE for link 16 that the model does not expect, at the first add of links 16 and 17, and seed 6 with a grant of 146 quanta for link 16 where the model gives 141. Neither was looked into, so it is not known whether the block or the model is wrong.
- `reconfig_weighted`, `reconfig_tiered` and `latency_modes` add a removed link again once the reference model shows it FREE, which the model does at the end of the drain, a few clocks before the block takes the DEREGISTER. The commit follows about 40 to 50 clocks later. A take delayed beyond that, for example behind a long `m_gate` stall, would fail that commit with DRAINING while the model expects it to land. This was estimated by reading and has not been seen in a run.

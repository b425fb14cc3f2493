# Kaltern-DBA

Kaltern-DBA is the upstream dynamic bandwidth allocation engine for one port of a 10G-EPON OLT: 256 logical links on up to 128 ONUs, one 333 MHz clock, ASAP7. REPORT records from the MAC's MPCP parser enter the block, each link's grant is sized, the grant is placed on a round-trip-compensated receive timeline, and a GATE record leaves for the framer. Software programs the block through AXI4-Lite and commits parameter changes at polling-cycle boundaries while traffic runs. The grant rule and the limited service scheme follow "Dynamic Bandwidth Allocation Schemes to Improve Utilization under Non-Uniform Traffic in Ethernet Passive Optical Networks" (section II, Table I, and section III).

The ports, records and registers are specified in `doc/interface.rst`. `doc/architecture.rst` describes the units, `doc/verification.rst` the test plan and `doc/design_review.rst` the review findings and what covers them. Software includes `sw/kd_regs.h`.

## Block diagram

Units marked `*` are built. The others are specified and not written yet.

```
             s_axil                                        irq
               |                                            ^
          *kd_reg <------------- *kd_cfg ------------------+
               |                    |  commit, add and remove, drain
    s_rpt --> *kd_rpt --> *kd_alloc <--> kd_fair
               ^    |        |
    re-poll    |    |        v
    bitmap ----+    |      *kd_tl --> *kd_gq --> m_gate     (polling build)
      ^             |        |    \--> kd_map --> m_map     (framed build)
      |             v        v
    kd_bmon <-- s_burst    kd_stat
      |
   *kd_disc <-- registration records from kd_rpt

              *kd_ctx holds link and ONU context for every unit
```

## What works

The polling build (`kd_top_poll`, file list `rtl/kd_poll.f`) runs end to end in limited mode:

- REPORT intake with the state, LLID, token, window and drift checks, bytes-to-quanta conversion, drop counters, the per-link re-poll entries and the polling-cycle tracking.
- Limited-mode allocation `max(min(R, GMAX), MIN_GRANT)` with the per-cycle budget ledger and ONU bundling.
- The grant timeline of the reference paper's Table I with `GATE_LEAD`, per-ONU overheads, the shared guard for bundled links, transmit deadlines, the lookahead limit, the overlap guard, reclaim of a cancelled last window and time loads.
- The deadline-ordered GATE queue with cancellation at the deadline and CANCEL re-polls.
- Shadow and active global parameters, link and ONU tables in two banks, commits with every validation check, epochs, and no grant computed from mixed values.
- Link add through REGISTER, ranging GATE and REGISTER_ACK with retries and random backoff, link removal through drain and DEREGISTER, and the registration FIFO for REGISTER_REQ records.
- Interrupts, an event FIFO and 24 counters.

## Building and testing

The test command is `make ci`, which runs lint, test, elab and mutants and prints the regression summary last. `bash .ci/run` installs what CI needs and runs it; on this 8-core machine the whole run took 11 minutes, most of it in the mutant builds. Outputs go to `build/`.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` with the waivers in `rtl/kd_lint.vlt`, and slang with `-Wextra -Werror`, over `rtl/kd_poll.f` |
| `make test` | builds the top-level testbench (`dv/tb`) and the kd_tl and kd_gq unit benches, runs every line of `dv/tests.list` and both unit benches, and ends with `N passed, N failed` |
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

- Weighted max-min and tiered SLA modes grant only the base amount: kd_fair, the water level and the remainder carry are not built. The P2 utilization, knee and fairness figures are therefore not measured yet.
- kd_bmon is not built: `s_burst` records are accepted, counted and discarded, no window is retired, so a link whose REPORT is lost is not polled again (the first design-review finding stays open), and misses, rogue ONUs and quarantine after misses are not detected. Discovery windows and reranging after quarantine are not built either, so a QUARANTINED link stays so until a commit disables it.
- kd_stat, kd_map and the framed build are not built.
- `make pnr` has not completed a layout. The one unit run started (kd_tl) was stopped in detailed routing. The gate-level check from X in Icarus has not been run.
- `make synth` runs 25 minutes on this machine, most of it in ABC mapping.
- The kd_alloc mutant rows are not in CI yet: with the commit checks, the budget ledger cannot bind in limited mode or in the base-only weighted modes, so no test can see the ledger until the weighted share exists. For the same reason one kd_rpt row (the unserved count that feeds the ledger reserve) is waived as equivalent in this build, and one kd_ctx row (the per-link copy of an ONU's blocked bit, which nothing sets before kd_bmon exists) is waived too. 23 of the 30 rows are drawn; the rest are kept for the units still to come.
- The SymbiYosys harnesses (`formal/`) are run by hand, not in CI. On the current kd_tl and kd_gq the bounded runs passed steps 0 to 18 of 20 and 0 to 10 of 12 and did not finish the last steps; the first versions of both units passed at full depth.
- An OVERLAP event raised while the previous one is still waiting for the event FIFO is lost without an `EVT_OVF` count (the `OVERLAP` counter still counts it).
- When a window is placed between a REPORT's table read and its decision, the REPORT is dropped as `DROP_TOKEN` rather than `DROP_WINDOW`. The grant outcome is right; only the counter depends on pipeline timing.
- A REGISTER_REQ whose receive time is earlier than its timestamp has no specified RTT value, and no test sends one.

`verilator_config

// TOP, POLLING BUILD
// Bursts are only counted until kd_bmon is in place, so their data is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kd_top_poll.v" -match "*'s_burst_tdata'*"
// The burst-monitor event source has no unit behind it yet, so its ready bit is left open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kd_top_poll.v" -match "*'evt_ready'?4]"

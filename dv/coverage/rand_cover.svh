// Features of the whole-block random test that ran together, one sample a scenario.

// FEATURE CROSSES
// Every pair of features is crossed. Few seeds hit some pairs, so these are not
// cover points of make coverage. The seed sweep counts them from the FEATURES
// line of each scenario, with the same names and bins.
covergroup rand_cover_cg with function sample(rand_features_t f);
  scan: coverpoint f.scan_on {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  lbist: coverpoint f.lbist_on {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  ctrl0: coverpoint f.ctrl_running[0] {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  ctrl1: coverpoint f.ctrl_running[1] {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  ctrl2: coverpoint f.ctrl_running[2] {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  pause: coverpoint f.pause_used {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  diag: coverpoint f.diag {
    bins none = {RAND_DIAG_NONE};
    bins pins = {RAND_DIAG_PINS};
    bins memory = {RAND_DIAG_MEMORY};
  }
  sched: coverpoint f.sched_on {
    bins off = {1'b0};
    bins on = {1'b1};
  }
  bus: coverpoint f.parallel {
    bins serial = {1'b0};
    bins parallel = {1'b1};
  }
  master: coverpoint {f.master == RAND_MASTER_IST, f.takeover} {
    bins tap = {2'b00};
    bins sequencer = {2'b10};
    bins takeover = {2'b11};
  }
  reset: coverpoint f.reset {
    bins none = {RAND_RESET_NONE};
    bins sys = {RAND_RESET_SYS};
    bins trst = {RAND_RESET_TRST};
  }
  all_units: coverpoint f.scan_on && f.lbist_on && f.ctrl_running[0] && f.ctrl_running[1] &&
                      f.ctrl_running[2] && f.pause_used && f.diag != RAND_DIAG_NONE &&
                      f.sched_on {
    bins together = {1'b1};
  }
  scan_lbist: cross scan, lbist;
  scan_ctrl0: cross scan, ctrl0;
  scan_ctrl1: cross scan, ctrl1;
  scan_ctrl2: cross scan, ctrl2;
  scan_pause: cross scan, pause;
  scan_diag: cross scan, diag;
  scan_sched: cross scan, sched;
  scan_bus: cross scan, bus;
  scan_master: cross scan, master;
  scan_reset: cross scan, reset;
  lbist_ctrl0: cross lbist, ctrl0;
  lbist_ctrl1: cross lbist, ctrl1;
  lbist_ctrl2: cross lbist, ctrl2;
  lbist_pause: cross lbist, pause;
  lbist_diag: cross lbist, diag;
  lbist_sched: cross lbist, sched;
  lbist_bus: cross lbist, bus;
  lbist_master: cross lbist, master;
  lbist_reset: cross lbist, reset;
  ctrl0_ctrl1: cross ctrl0, ctrl1;
  ctrl0_ctrl2: cross ctrl0, ctrl2;
  ctrl0_pause: cross ctrl0, pause;
  ctrl0_diag: cross ctrl0, diag;
  ctrl0_sched: cross ctrl0, sched;
  ctrl0_bus: cross ctrl0, bus;
  ctrl0_master: cross ctrl0, master;
  ctrl0_reset: cross ctrl0, reset;
  ctrl1_ctrl2: cross ctrl1, ctrl2;
  ctrl1_pause: cross ctrl1, pause;
  ctrl1_diag: cross ctrl1, diag;
  ctrl1_sched: cross ctrl1, sched;
  ctrl1_bus: cross ctrl1, bus;
  ctrl1_master: cross ctrl1, master;
  ctrl1_reset: cross ctrl1, reset;
  ctrl2_pause: cross ctrl2, pause;
  ctrl2_diag: cross ctrl2, diag;
  ctrl2_sched: cross ctrl2, sched;
  ctrl2_bus: cross ctrl2, bus;
  ctrl2_master: cross ctrl2, master;
  ctrl2_reset: cross ctrl2, reset;
  pause_diag: cross pause, diag;
  pause_sched: cross pause, sched;
  pause_bus: cross pause, bus;
  pause_master: cross pause, master;
  pause_reset: cross pause, reset;
  diag_sched: cross diag, sched;
  diag_bus: cross diag, bus;
  diag_master: cross diag, master;
  diag_reset: cross diag, reset;
  sched_bus: cross sched, bus;
  sched_master: cross sched, master;
  sched_reset: cross sched, reset;
  bus_master: cross bus, master;
  bus_reset: cross bus, reset;
  master_reset: cross master, reset;
endgroup

rand_cover_cg rand_cover = new;

function automatic string rand_cover_on(bit value); /*verilator no_inline_task*/
  return value ? "on" : "off";
endfunction

function automatic void rand_cover_sample(rand_features_t f); /*verilator no_inline_task*/
  string diag;
  string bus;
  string master;
  string reset;
  rand_cover.sample(f);
  case (f.diag)
    RAND_DIAG_PINS: diag = "pins";
    RAND_DIAG_MEMORY: diag = "memory";
    default: diag = "none";
  endcase
  bus = f.parallel ? "parallel" : "serial";
  master = f.master == RAND_MASTER_TAP ? "tap" : f.takeover ? "takeover" : "sequencer";
  case (f.reset)
    RAND_RESET_SYS: reset = "sys";
    RAND_RESET_TRST: reset = "trst";
    default: reset = "none";
  endcase
  $display("FEATURES scan=%s lbist=%s ctrl0=%s ctrl1=%s ctrl2=%s pause=%s diag=%s sched=%s bus=%s master=%s reset=%s",
           rand_cover_on(f.scan_on), rand_cover_on(f.lbist_on), rand_cover_on(f.ctrl_running[0]),
           rand_cover_on(f.ctrl_running[1]), rand_cover_on(f.ctrl_running[2]),
           rand_cover_on(f.pause_used), diag, rand_cover_on(f.sched_on),
           bus, master, reset);
endfunction

// covers: REQ-ARC-040 REQ-ARC-071 REQ-ARC-072
package tb_test;
  localparam longint BUDGET = 4000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 0;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  // report only, no customer figure for MIGRATE
  localparam int PERF_TARGET = -1;
  localparam int PEAK_MIN = 0;
endpackage

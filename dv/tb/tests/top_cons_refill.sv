// covers: REQ-CALL-020 REQ-TIER-033 REQ-TIER-061
package tb_test;
  localparam longint BUDGET = 300000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 200;
  localparam int JITTER = 400;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

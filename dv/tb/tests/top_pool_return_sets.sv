// covers: REQ-CALL-021 REQ-CALL-023 REQ-TIER-034 REQ-TIER-035 REQ-TIER-038
package tb_test;
  localparam longint BUDGET = 300000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 16;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

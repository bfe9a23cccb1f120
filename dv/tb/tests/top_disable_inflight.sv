// covers: REQ-CALL-030 REQ-CALL-031 REQ-IF-035 REQ-HOST-020
package tb_test;
  localparam longint BUDGET = 2000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 400;
  localparam int JITTER = 0;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

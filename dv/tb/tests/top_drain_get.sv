// covers: REQ-HOST-020 REQ-CALL-030 REQ-IF-035
package tb_test;
  localparam longint BUDGET = 400000;
  localparam int READY_PCT = 0;
  localparam int LATENCY = 61;
  localparam int JITTER = 0;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

// covers: REQ-CALL-003 REQ-IF-082
package tb_test;
  localparam longint BUDGET = 4000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 0;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 28;
  localparam int PEAK_MIN = 0;
endpackage

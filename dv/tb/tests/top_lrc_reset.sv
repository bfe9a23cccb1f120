// covers: REQ-CALL-040 REQ-IF-010 REQ-IF-012 REQ-IF-063
package tb_test;
  localparam longint BUDGET = 2000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 16;
  localparam int RESET_AFTER_CQ = 1;
  localparam bit FIRST_CYCLE = 1;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

// covers: REQ-CALL-011 REQ-HOST-017 REQ-HOST-024 REQ-IF-030 REQ-IF-038
package tb_test;
  localparam longint BUDGET = 500000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 16;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

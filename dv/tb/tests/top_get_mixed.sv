// covers: REQ-GET-001 REQ-GET-002 REQ-GET-030 REQ-IF-003
package tb_test;
  localparam longint BUDGET = 3000000;
  localparam int READY_PCT = 30;
  localparam int LATENCY = 200;
  localparam int JITTER = 100;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

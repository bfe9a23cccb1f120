// covers: REQ-IF-063 REQ-IF-064 REQ-IF-065 REQ-IF-067 REQ-IF-073 REQ-IF-082 REQ-GET-002 REQ-GET-060 REQ-GET-063 REQ-RS-045 REQ-RS-046 REQ-STRIPE-037
package tb_test;
  localparam longint BUDGET = 1000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 16;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

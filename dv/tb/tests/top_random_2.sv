// covers: REQ-CALL-001 REQ-CALL-002 REQ-CALL-003 REQ-CALL-004 REQ-CALL-010 REQ-GET-001 REQ-GET-002 REQ-GET-003 REQ-GET-020 REQ-GET-023 REQ-GET-024 REQ-GET-025 REQ-GET-030 REQ-GET-031 REQ-IF-003
package tb_test;
  localparam longint BUDGET = 6000000;
  localparam int READY_PCT = 40;
  localparam int LATENCY = 300;
  localparam int JITTER = 200;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

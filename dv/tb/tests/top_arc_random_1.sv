// covers: REQ-ARC-060 REQ-ARC-070
package tb_test;
  localparam longint BUDGET = 6000000;
  localparam int READY_PCT = 20;
  localparam int LATENCY = 150;
  localparam int JITTER = 60;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = 0;
  localparam int PEAK_MIN = 0;
endpackage

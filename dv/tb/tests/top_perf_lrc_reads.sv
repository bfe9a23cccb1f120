// covers: REQ-IF-064 REQ-IF-067 REQ-GET-061 REQ-GET-063
package tb_test;
  localparam longint BUDGET = 1000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 0;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  localparam int PERF_TARGET = -1;
  localparam int PEAK_MIN = 0;
  localparam bit READ_CHECK = 1;
  localparam bit PERF_WINDOWS = 1;
endpackage

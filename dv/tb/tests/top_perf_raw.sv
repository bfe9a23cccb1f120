// covers: REQ-LZC-015
package tb_test;
  localparam longint BUDGET = 4000000;
  localparam int READY_PCT = 10;
  localparam int LATENCY = 120;
  localparam int JITTER = 0;
  localparam int RESET_AFTER_CQ = 0;
  localparam bit FIRST_CYCLE = 0;
  localparam int SLOW_SOURCE = 0;
  // 100 Gb/s is 12.5 GB/s, 26.04 bytes per cycle at 480 MHz
  localparam real PERF_TARGET = 26.04;
  localparam int PEAK_MIN = 0;
endpackage

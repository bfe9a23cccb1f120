module en_get_out_list #(
    parameter integer BEATS = 8
) (
    input wire clk,
    input wire rst_n,

    // lists to read
    input  wire        ljob_valid,
    output wire        ljob_ready,
    input  wire [ 3:0] ljob_job,
    input  wire [63:0] ljob_sgl,
    input  wire [15:0] ljob_sglcnt,

    // read client
    output wire         list_cmd_valid,
    input  wire         list_cmd_ready,
    output wire [ 63:0] list_cmd_addr,
    output wire [ 23:0] list_cmd_len,
    output wire [  3:0] list_cmd_job,
    output wire         list_cmd_tagged,
    output wire         list_cmd_eop,
    input  wire         list_dat_valid,
    // verilator lint_off UNUSEDSIGNAL
    // reserved entry bytes, and a byte count that is always a whole number of entries
    input  wire [511:0] list_dat_data,
    input  wire [  6:0] list_dat_bytes,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         list_dat_eop,
    // verilator lint_off UNUSEDSIGNAL
    // a failed read gives zero entries, which the writer skips, and marks the job
    input  wire         list_dat_err,
    // verilator lint_on UNUSEDSIGNAL
    output reg          list_credit,

    // destination segments in list order
    output wire        seg_valid,
    input  wire        seg_ready,
    output wire [63:0] seg_addr,
    output wire [31:0] seg_len,
    output wire        seg_last
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENTRIES = 4;
  localparam integer ENTRY_W = 96;
  localparam integer BEAT_W = ENTRIES * ENTRY_W + 3;

  // commands, one per list
  assign list_cmd_valid  = ljob_valid;
  assign ljob_ready      = list_cmd_ready;
  assign list_cmd_addr   = ljob_sgl;
  assign list_cmd_len    = {4'd0, ljob_sglcnt, 4'd0};
  assign list_cmd_job    = ljob_job;
  assign list_cmd_tagged = 1'b1;
  assign list_cmd_eop    = 1'b1;

  // beats keep bytes 0 to 11 of each entry
  wire [         BEAT_W-1:0] beat_in_data;
  wire [         BEAT_W-1:0] beat_out_data;
  wire                       beat_out_valid;
  // verilator lint_off UNUSEDSIGNAL
  // credits bound the fill, the checker watches the overflow
  wire                       beat_in_ready;
  wire [$clog2(BEATS+1)-1:0] beat_count;
  // verilator lint_on UNUSEDSIGNAL
  reg  [                1:0] entry_index;
  wire                       seg_beat_end;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign beat_in_data[entry*ENTRY_W+:ENTRY_W] = list_dat_data[entry*128+:ENTRY_W];
    end
  endgenerate

  // entries in the beat less one, and the end of the list
  assign beat_in_data[BEAT_W-3+:2] = list_dat_bytes[5:4] - 2'd1;
  assign beat_in_data[BEAT_W-1] = list_dat_eop;

  en_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (list_dat_valid),
      .in_ready (beat_in_ready),
      .in_data  (beat_in_data),
      .out_valid(beat_out_valid),
      .out_ready(seg_valid && seg_ready && seg_beat_end),
      .out_data (beat_out_data),
      .count    (beat_count)
  );

  wire [1:0] beat_top = beat_out_data[BEAT_W-3+:2];
  assign seg_beat_end = entry_index == beat_top;
  wire [ENTRY_W-1:0] seg_entry = beat_out_data[entry_index*ENTRY_W+:ENTRY_W];

  assign seg_valid = beat_out_valid;
  assign seg_addr  = seg_entry[63:0];
  assign seg_len   = seg_entry[95:64];
  assign seg_last  = seg_beat_end && beat_out_data[BEAT_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_index <= 2'd0;
      list_credit <= 1'b0;
    end else begin
      list_credit <= seg_valid && seg_ready && seg_beat_end;
      if (seg_valid && seg_ready) entry_index <= seg_beat_end ? 2'd0 : entry_index + 2'd1;
    end
  end

endmodule

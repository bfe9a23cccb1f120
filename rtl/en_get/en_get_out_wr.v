module en_get_out_wr #(
    parameter integer TRACK = 32
) (
    input wire clk,
    input wire rst_n,

    // jobs to write
    input  wire        wjob_valid,
    output wire        wjob_ready,
    input  wire [ 3:0] wjob_job,
    input  wire [31:0] wjob_len,

    // destination segments
    input  wire        seg_valid,
    output wire        seg_ready,
    input  wire [63:0] seg_addr,
    input  wire [31:0] seg_len,
    input  wire        seg_last,

    // object bytes, last on the job's end
    input  wire         obj_valid,
    output wire         obj_ready,
    input  wire [255:0] obj_data,
    input  wire [  5:0] obj_bytes,
    input  wire         obj_last,

    // job status from the data path
    input  wire sts_valid,
    output wire sts_ready,
    input  wire sts_bad,

    // write client
    output wire         dst_cmd_valid,
    input  wire         dst_cmd_ready,
    output wire [ 63:0] dst_cmd_addr,
    output wire [ 12:0] dst_cmd_len,
    output wire [  3:0] dst_cmd_job,
    output wire         dst_cmd_tagged,
    output wire         dst_dat_valid,
    input  wire         dst_dat_ready,
    output wire [255:0] dst_dat_data,
    output wire         dst_dat_last,
    input  wire         dst_done_valid,
    input  wire         dst_done_err,
    input  wire [ 15:0] job_err,

    // job end
    output wire       gend_valid,
    input  wire       gend_ready,
    output wire [3:0] gend_job,
    output wire [7:0] gend_status
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] CUT_IDLE = 3'd0;
  localparam [2:0] CUT_SEG = 3'd1;
  localparam [2:0] CUT_SIZE = 3'd2;
  localparam [2:0] CUT_EMIT = 3'd3;
  localparam [2:0] CUT_END = 3'd4;

  localparam [12:0] PIECE_MAX = 13'd4096;
  localparam integer CMD_W = 1 + 64 + 13 + 4 + 1;
  localparam integer TRACK_W = $clog2(TRACK + 1);

  // command cutter
  reg [2:0] cut_state;
  reg [3:0] cut_job;
  reg [31:0] cut_job_left;
  reg [63:0] cut_addr;
  reg [31:0] cut_seg_left;
  reg cut_seg_last;
  reg [12:0] cut_take_r;

  wire [12:0] cut_cap = cut_addr[5:0] == 6'd0 ? PIECE_MAX : {7'd0, 6'd32 - {1'b0, cut_addr[4:0]}};
  wire cut_cap_fits = cut_seg_left[31:13] != 19'd0 || cut_seg_left[12:0] >= cut_cap;
  wire [12:0] cut_take = cut_cap_fits ? cut_cap : cut_seg_left[12:0];

  wire cmd_in_valid;
  wire cmd_in_ready;
  wire [CMD_W-1:0] cmd_in_data;
  wire cmd_out_valid;
  wire cmd_out_ready;
  wire [CMD_W-1:0] cmd_out_data;
  // verilator lint_off UNUSEDSIGNAL
  wire [2:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL

  assign wjob_ready = cut_state == CUT_IDLE;
  assign seg_ready  = cut_state == CUT_SEG;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_state    <= CUT_IDLE;
      cut_job      <= 4'd0;
      cut_job_left <= 32'd0;
      cut_seg_left <= 32'd0;
      cut_seg_last <= 1'b0;
    end else begin
      case (cut_state)
        CUT_IDLE: begin
          if (wjob_valid) begin
            cut_job      <= wjob_job;
            cut_job_left <= wjob_len;
            cut_state    <= CUT_SEG;
          end
        end

        // bytes past len are never written, so a segment is cut to what the job still needs
        CUT_SEG: begin
          if (seg_valid) begin
            cut_seg_left <= seg_len < cut_job_left ? seg_len : cut_job_left;
            cut_seg_last <= seg_last;
            cut_state    <= CUT_SIZE;
          end
        end

        // the size and the address step take a cycle each to keep the 64-bit add alone
        CUT_SIZE: begin
          if (cut_seg_left == 32'd0) cut_state <= cut_seg_last ? CUT_END : CUT_SEG;
          else cut_state <= CUT_EMIT;
        end

        CUT_EMIT: begin
          if (cmd_in_ready) begin
            cut_seg_left <= cut_seg_left - {19'd0, cut_take_r};
            cut_job_left <= cut_job_left - {19'd0, cut_take_r};
            cut_state    <= CUT_SIZE;
          end
        end

        default: begin
          if (cmd_in_ready) cut_state <= CUT_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cut_state == CUT_SEG) cut_addr <= seg_addr;
    else if (cut_state == CUT_EMIT && cmd_in_ready) cut_addr <= cut_addr + {51'd0, cut_take_r};
    if (cut_state == CUT_SIZE) cut_take_r <= cut_take;
  end

  // a piece, or the job's end with the short-list flag
  assign cmd_in_valid = cut_state == CUT_EMIT || cut_state == CUT_END;
  assign cmd_in_data = {cut_state == CUT_END, cut_addr, cut_take_r, cut_job, cut_job_left != 32'd0};

  en_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(4)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_in_valid),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in_data),
      .out_valid(cmd_out_valid),
      .out_ready(cmd_out_ready),
      .out_data (cmd_out_data),
      .count    (cmd_count)
  );

  wire        cmd_end = cmd_out_data[CMD_W-1];
  wire [12:0] cmd_len = cmd_out_data[5+:13];
  wire [ 3:0] cmd_job = cmd_out_data[1+:4];
  wire        cmd_short = cmd_out_data[0];

  wire        size_in_ready;
  wire        track_in_ready;
  wire        cmd_room = size_in_ready && track_in_ready;

  assign dst_cmd_valid  = cmd_out_valid && !cmd_end && cmd_room;
  assign dst_cmd_addr   = cmd_out_data[18+:64];
  assign dst_cmd_len    = cmd_len;
  assign dst_cmd_job    = cmd_job;
  assign dst_cmd_tagged = 1'b1;
  assign cmd_out_ready  = cmd_out_valid && cmd_room && (cmd_end || dst_cmd_ready);

  wire        cmd_pass = cmd_out_valid && cmd_out_ready;

  // command sizes for the data side, zero marks the job's end
  wire        size_out_valid;
  wire        size_out_ready;
  wire [12:0] size_out;
  // verilator lint_off UNUSEDSIGNAL
  wire [ 2:0] size_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(13),
      .DEPTH(4)
  ) u_size (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_pass),
      .in_ready (size_in_ready),
      .in_data  (cmd_end ? 13'd0 : cmd_len),
      .out_valid(size_out_valid),
      .out_ready(size_out_ready),
      .out_data (size_out),
      .count    (size_count)
  );

  // object bytes in full words
  wire         pack_valid;
  wire         pack_ready;
  wire [255:0] pack_data;
  // verilator lint_off UNUSEDSIGNAL
  // the lanes past the job's last byte are zero and serve as padding
  wire [  5:0] pack_bytes;
  // verilator lint_on UNUSEDSIGNAL
  wire         pack_last;

  en_pack #(
      .IN_BYTES (32),
      .OUT_BYTES(32)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (obj_valid),
      .in_ready (obj_ready),
      .in_data  (obj_data),
      .in_bytes (obj_bytes),
      .in_last  (obj_last),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_data),
      .out_bytes(pack_bytes),
      .out_last (pack_last)
  );

  // data cursor, zero words stand in once the job's bytes have run out
  reg  [ 4:0] data_pos;
  reg  [12:0] data_left;
  reg         data_first;
  reg         data_ended;

  wire        data_end = size_out == 13'd0;
  wire        word_valid = data_ended || pack_valid;
  wire [ 5:0] word_avail = 6'd32 - {1'b0, data_pos};
  wire [12:0] data_need = data_first ? size_out : data_left;
  wire        data_fits = {7'd0, word_avail} >= data_need;
  wire [ 5:0] data_pos_next = {1'b0, data_pos} + data_need[5:0];

  wire        align_in_valid;
  wire        align_in_ready;
  wire        align_take = align_in_valid && align_in_ready;
  wire        drain_step = size_out_valid && data_end;

  assign align_in_valid = size_out_valid && !data_end && word_valid;

  wire word_done = align_take && (!data_fits || data_pos_next == 6'd32);
  assign pack_ready = !data_ended && (drain_step || word_done);
  assign size_out_ready = (align_take && data_fits) || (drain_step && (data_ended ||
      (pack_valid && pack_last)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pos   <= 5'd0;
      data_left  <= 13'd0;
      data_first <= 1'b1;
      data_ended <= 1'b0;
    end else begin
      if (pack_valid && pack_ready && pack_last) data_ended <= 1'b1;
      if (drain_step && size_out_ready) begin
        data_ended <= 1'b0;
        data_pos   <= 5'd0;
      end else if (align_take) begin
        if (data_fits) begin
          data_first <= 1'b1;
          data_pos   <= data_pos_next[4:0];
        end else begin
          data_first <= 1'b0;
          data_left  <= data_need - {7'd0, word_avail};
          data_pos   <= 5'd0;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the command length already tells the client how many bytes the last word holds
  wire [5:0] align_out_bytes;
  // verilator lint_on UNUSEDSIGNAL

  en_realign #(
      .BEAT_BYTES(32)
  ) u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (align_in_valid),
      .in_ready (align_in_ready),
      .in_data  (data_ended ? 256'd0 : pack_data),
      .in_offset(data_pos),
      .in_last  (data_fits),
      .in_end   (data_pos_next),
      .out_valid(dst_dat_valid),
      .out_ready(dst_dat_ready),
      .out_data (dst_dat_data),
      .out_bytes(align_out_bytes),
      .out_last (dst_dat_last)
  );

  // commands and job ends in issue order
  wire               track_out_valid;
  wire [        5:0] track_out;
  // verilator lint_off UNUSEDSIGNAL
  wire [TRACK_W-1:0] track_count;
  wire               done_in_ready;
  wire [TRACK_W-1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL
  wire               done_out_valid;
  wire               done_out_err;
  reg                done_bad;
  wire               done_pop;
  wire               track_pop;

  en_fifo #(
      .WIDTH(6),
      .DEPTH(TRACK)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_pass),
      .in_ready (track_in_ready),
      .in_data  ({cmd_end, cmd_job, cmd_short}),
      .out_valid(track_out_valid),
      .out_ready(track_pop),
      .out_data (track_out),
      .count    (track_count)
  );

  // a done of the next job can arrive while this job's end waits for its status
  en_fifo #(
      .WIDTH(1),
      .DEPTH(TRACK)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dst_done_valid),
      .in_ready (done_in_ready),
      .in_data  (dst_done_err),
      .out_valid(done_out_valid),
      .out_ready(done_pop),
      .out_data (done_out_err),
      .count    (done_count)
  );

  wire       track_end = track_out[5];
  wire [3:0] track_job = track_out[4:1];
  wire       track_short = track_out[0];
  assign done_pop = track_out_valid && !track_end && done_out_valid;
  wire gend_fire = gend_valid && gend_ready;
  assign track_pop = done_pop || gend_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_bad <= 1'b0;
    else if (gend_fire) done_bad <= 1'b0;
    else if (done_pop && done_out_err) done_bad <= 1'b1;
  end

  // status, the first of dma error and corrupt data
  wire gend_dma = track_short || done_bad || job_err[track_job];

  assign gend_valid  = track_out_valid && track_end && sts_valid;
  assign gend_job    = track_job;
  assign gend_status = gend_dma ? EN_ST_DMA_ERROR : (sts_bad ? EN_ST_DATA_CORRUPT : EN_ST_OK);
  assign sts_ready   = gend_fire;

endmodule

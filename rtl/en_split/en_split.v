module en_split #(
    parameter integer CMD_DEPTH = 16,
    parameter integer SEG_DEPTH = 4
) (
    input clk,
    input rst_n,

    // source plans
    input         splan_valid,
    output        splan_ready,
    input  [ 3:0] splan_job,
    input  [31:0] splan_len,
    input  [63:0] splan_sgl,
    input  [15:0] splan_sglcnt,

    // list walker
    output reg        sgl_cmd_valid,
    input             sgl_cmd_ready,
    output reg [63:0] sgl_cmd_addr,
    output reg [15:0] sgl_cmd_cnt,
    output reg [ 3:0] sgl_cmd_job,
    input             sgl_seg_valid,
    output            sgl_seg_ready,
    input      [63:0] sgl_seg_addr,
    input      [31:0] sgl_seg_len,
    input             sgl_seg_last,
    input             sgl_seg_err,

    // blocks to the compressors
    output [ 3:0] blk_valid,
    input  [ 3:0] blk_ready,
    output [15:0] blk_job,
    output [11:0] blk_tag,
    output [67:0] blk_len,

    // source reads, clients 2 to 5
    output [  3:0] rd_cmd_valid,
    input  [  3:0] rd_cmd_ready,
    output [255:0] rd_cmd_addr,
    output [ 95:0] rd_cmd_len,
    output [ 15:0] rd_cmd_job,
    output [  3:0] rd_cmd_tagged,
    output [  3:0] rd_cmd_eop,

    // dispatch order to en_merge
    output       disp_valid,
    input        disp_ready,
    output [1:0] disp_eng,
    output [3:0] disp_job,
    output [2:0] disp_tag,
    output       disp_last,
    input        taken,

    // short list
    output reg       split_short_valid,
    output reg [3:0] split_short_job
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENG = EN_ENGINES;
  localparam integer JOB_W = EN_JOB_W;
  localparam integer IDX_W = EN_LEN_W - 16;
  localparam integer BLK_W = EN_BLOCK_W;
  localparam integer ADDR_W = EN_ADDR_W;
  localparam integer SEG_LEN_W = 32;
  localparam [BLK_W-1:0] BLK_FULL = EN_BLOCK_BYTES[BLK_W-1:0];
  localparam integer INFLIGHT_W = 4;
  localparam [INFLIGHT_W-1:0] INFLIGHT_MAX = EN_TAGS[INFLIGHT_W-1:0];
  localparam integer FILL_DELAY_W = 2;

  // plan fifo fields
  localparam integer PLAN_W = JOB_W + IDX_W + BLK_W;

  // segment fifo fields
  localparam integer SEG_W = ADDR_W + SEG_LEN_W + 2;

  // read command fifo fields
  localparam integer CMD_W = ADDR_W + BLK_W + 1 + JOB_W;
  localparam integer CMD_LEN_LO = ADDR_W;
  localparam integer CMD_EOP = ADDR_W + BLK_W;
  localparam integer CMD_JOB_LO = CMD_EOP + 1;

  // dispatch fifo fields
  localparam integer DISP_W = EN_ENG_W + JOB_W + EN_TAG_W + 1;
  localparam integer DISP_DEPTH = EN_TAGS;

  // plan fifo
  wire              plan_in_ready;
  wire              plan_out_valid;
  wire              plan_out_ready;
  wire [PLAN_W-1:0] plan_out_data;
  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs cover them
  wire [       1:0] plan_count;
  // verilator lint_on UNUSEDSIGNAL

  wire              splan_fire = splan_valid && splan_ready;
  wire              splan_len_even = (splan_len[15:0] == 16'd0);
  wire [ IDX_W-1:0] splan_last_idx = splan_len[31:16] - {{(IDX_W - 1) {1'b0}}, splan_len_even};
  wire [ BLK_W-1:0] splan_last_len = splan_len_even ? BLK_FULL : {1'b0, splan_len[15:0]};

  // one plan every other cycle at most, so sgl_cmd_ready does not reach splan_ready
  assign splan_ready = plan_in_ready && !sgl_cmd_valid;

  en_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(2)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (splan_fire),
      .in_ready (plan_in_ready),
      .in_data  ({splan_job, splan_last_idx, splan_last_len}),
      .out_valid(plan_out_valid),
      .out_ready(plan_out_ready),
      .out_data (plan_out_data),
      .count    (plan_count)
  );

  // list walker command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sgl_cmd_valid <= 1'b0;
    end else if (splan_fire) begin
      sgl_cmd_valid <= 1'b1;
    end else if (sgl_cmd_ready) begin
      sgl_cmd_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (splan_fire) begin
      sgl_cmd_addr <= splan_sgl;
      sgl_cmd_cnt  <= splan_sglcnt;
      sgl_cmd_job  <= splan_job;
    end
  end

  // segment fifo
  wire                           seg_out_valid;
  wire                           seg_out_ready;
  wire [              SEG_W-1:0] seg_out_data;
  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs cover them
  wire [$clog2(SEG_DEPTH+1)-1:0] seg_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sgl_seg_valid),
      .in_ready (sgl_seg_ready),
      .in_data  ({sgl_seg_err, sgl_seg_last, sgl_seg_len, sgl_seg_addr}),
      .out_valid(seg_out_valid),
      .out_ready(seg_out_ready),
      .out_data (seg_out_data),
      .count    (seg_count)
  );

  wire [ADDR_W-1:0] seg_head_addr = seg_out_data[ADDR_W-1:0];
  wire [SEG_LEN_W-1:0] seg_head_len = seg_out_data[ADDR_W+:SEG_LEN_W];
  wire seg_head_last = seg_out_data[ADDR_W+SEG_LEN_W];
  wire seg_head_err = seg_out_data[ADDR_W+SEG_LEN_W+1];

  // object state
  reg split_obj_valid;
  reg [JOB_W-1:0] split_job;
  reg [IDX_W-1:0] split_last_idx;
  reg [BLK_W-1:0] split_last_len;
  reg [IDX_W-1:0] split_blk_idx;
  reg split_blk_left;
  reg split_last_popped;
  reg split_fill;
  reg [FILL_DELAY_W-1:0] split_fill_wait;

  // open block
  reg split_blk_open;
  reg [EN_ENG_W-1:0] split_blk_eng;
  reg [BLK_W-1:0] split_blk_rem;
  reg split_blk_final;

  // current segment
  reg split_cur_valid;
  reg [ADDR_W-1:0] split_cur_addr;
  reg [ADDR_W-BLK_W-1:0] split_cur_high_inc;
  reg [SEG_LEN_W-1:0] split_cur_rem;
  reg split_cur_last;
  reg split_cur_err;
  reg split_cur_zero;

  reg [INFLIGHT_W-1:0] split_inflight;

  // dispatch
  wire disp_in_ready;
  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs cover them
  wire [$clog2(DISP_DEPTH+1)-1:0] disp_count;
  // verilator lint_on UNUSEDSIGNAL
  wire blk_is_final = (split_blk_idx == split_last_idx);
  wire [BLK_W-1:0] blk_len_next = blk_is_final ? split_last_len : BLK_FULL;
  wire                   dispatch_want = split_obj_valid && split_blk_left && !split_blk_open &&
                                         (split_inflight != INFLIGHT_MAX) && disp_in_ready;
  wire [ENG-1:0] eng_grant = blk_ready & ~(blk_ready - 4'd1);
  wire dispatch_go = dispatch_want && (blk_ready != 4'd0);
  wire [EN_ENG_W-1:0] eng_grant_idx = {eng_grant[3] | eng_grant[2], eng_grant[3] | eng_grant[1]};

  assign blk_valid = dispatch_want ? eng_grant : 4'd0;
  assign blk_job   = {ENG{split_job}};
  assign blk_tag   = {ENG{split_blk_idx[EN_TAG_W-1:0]}};
  assign blk_len   = {ENG{blk_len_next}};

  en_fifo #(
      .WIDTH(DISP_W),
      .DEPTH(DISP_DEPTH)
  ) u_disp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dispatch_go),
      .in_ready (disp_in_ready),
      .in_data  ({eng_grant_idx, split_job, split_blk_idx[EN_TAG_W-1:0], blk_is_final}),
      .out_valid(disp_valid),
      .out_ready(disp_ready),
      .out_data ({disp_eng, disp_job, disp_tag, disp_last}),
      .count    (disp_count)
  );

  // cutting
  wire cmd_ready_cur;
  wire rem_high_zero = (split_cur_rem[SEG_LEN_W-1:BLK_W] == 0);
  wire seg_ends = rem_high_zero && (split_cur_rem[BLK_W-1:0] <= split_blk_rem);
  wire blk_ends = !rem_high_zero || (split_cur_rem[BLK_W-1:0] >= split_blk_rem);
  wire [BLK_W-1:0] piece_len = seg_ends ? split_cur_rem[BLK_W-1:0] : split_blk_rem;
  wire fill_go = split_fill && (split_fill_wait == 0);

  wire cut_seg = split_blk_open && !split_fill && split_cur_valid && !split_cur_err;
  wire cut_push = cut_seg && !split_cur_zero;
  wire cut_go = cut_seg && (split_cur_zero || cmd_ready_cur);
  wire fill_push = split_blk_open && fill_go;
  wire fill_done = fill_push && cmd_ready_cur;
  wire cmd_push = cut_push || fill_push;

  wire              err_hit = split_cur_valid && split_cur_err && !split_fill &&
                              (split_blk_open || split_blk_left);
  wire seg_drop = split_cur_valid && (split_fill || (!split_blk_open && !split_blk_left));
  wire seg_consume = seg_drop || err_hit || (cut_go && seg_ends);
  wire              list_short = err_hit ||
                                 (cut_go && seg_ends && split_cur_last && !(blk_ends && split_blk_final));

  wire blk_close = fill_done || (cut_go && blk_ends);
  wire              obj_done = split_obj_valid && !split_blk_left && !split_blk_open &&
                               split_last_popped && !split_cur_valid;
  wire obj_load = (!split_obj_valid || obj_done) && plan_out_valid;
  wire              seg_load = split_obj_valid && !split_last_popped &&
                               (!split_cur_valid || seg_consume) && seg_out_valid;

  assign plan_out_ready = obj_load;
  assign seg_out_ready  = seg_load;

  wire [ADDR_W-1:0] cmd_addr = split_fill ? {ADDR_W{1'b0}} : split_cur_addr;

  // the address steps by a block length, so its high part takes a kept increment or stays
  wire [BLK_W:0] cur_low_sum = {1'b0, split_cur_addr[BLK_W-1:0]} + {1'b0, split_blk_rem};
  wire cur_carry = cur_low_sum[BLK_W];
  wire [ BLK_W-1:0] cmd_len = split_fill ? split_blk_rem : piece_len;
  wire              cmd_eop = split_fill || blk_ends;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_obj_valid   <= 1'b0;
      split_blk_left    <= 1'b0;
      split_last_popped <= 1'b0;
      split_fill        <= 1'b0;
      split_fill_wait   <= {FILL_DELAY_W{1'b0}};
      split_blk_open    <= 1'b0;
      split_cur_valid   <= 1'b0;
      split_inflight    <= {INFLIGHT_W{1'b0}};
      split_short_valid <= 1'b0;
      split_short_job   <= {JOB_W{1'b0}};
    end else begin
      split_short_valid <= list_short;
      split_short_job   <= split_job;

      // object
      if (obj_load) begin
        split_obj_valid   <= 1'b1;
        split_blk_left    <= 1'b1;
        split_last_popped <= 1'b0;
        split_fill        <= 1'b0;
      end else begin
        if (obj_done) begin
          split_obj_valid <= 1'b0;
        end
        if (dispatch_go && blk_is_final) begin
          split_blk_left <= 1'b0;
        end
        if (seg_load && seg_head_last) begin
          split_last_popped <= 1'b1;
        end
        if (list_short) begin
          split_fill <= 1'b1;
        end
      end

      // commands covering a short list wait until the job is marked failed
      if (list_short) begin
        split_fill_wait <= {FILL_DELAY_W{1'b1}};
      end else if (split_fill_wait != 0) begin
        split_fill_wait <= split_fill_wait - 1'b1;
      end

      // block
      if (dispatch_go) begin
        split_blk_open <= 1'b1;
      end else if (blk_close) begin
        split_blk_open <= 1'b0;
      end

      // segment
      if (seg_load) begin
        split_cur_valid <= 1'b1;
      end else if (seg_consume) begin
        split_cur_valid <= 1'b0;
      end

      if (dispatch_go != taken) begin
        split_inflight <= dispatch_go ? split_inflight + 1'b1 : split_inflight - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (obj_load) begin
      split_job      <= plan_out_data[PLAN_W-1-:JOB_W];
      split_last_idx <= plan_out_data[BLK_W+:IDX_W];
      split_last_len <= plan_out_data[BLK_W-1:0];
      split_blk_idx  <= {IDX_W{1'b0}};
    end else if (dispatch_go) begin
      split_blk_idx <= split_blk_idx + 1'b1;
    end

    if (dispatch_go) begin
      split_blk_eng   <= eng_grant_idx;
      split_blk_rem   <= blk_len_next;
      split_blk_final <= blk_is_final;
    end else if (cut_go && !blk_ends) begin
      split_blk_rem <= split_blk_rem - split_cur_rem[BLK_W-1:0];
    end

    if (seg_load) begin
      split_cur_addr <= seg_head_addr;
      split_cur_high_inc <= seg_head_addr[ADDR_W-1:BLK_W] + 1'b1;
      split_cur_rem  <= seg_head_len;
      split_cur_last <= seg_head_last;
      split_cur_err  <= seg_head_err;
      split_cur_zero <= (seg_head_len == 0);
    end else if (cut_go && !seg_ends) begin
      split_cur_addr <= {
        cur_carry ? split_cur_high_inc : split_cur_addr[ADDR_W-1:BLK_W], cur_low_sum[BLK_W-1:0]
      };
      if (cur_carry) begin
        split_cur_high_inc <= split_cur_high_inc + 1'b1;
      end
      split_cur_rem  <= split_cur_rem - {{(SEG_LEN_W - BLK_W) {1'b0}}, split_blk_rem};
    end
  end

  // read command fifos, one per compressor
  wire [ENG-1:0] cmd_in_ready;

  assign cmd_ready_cur = cmd_in_ready[split_blk_eng];

  genvar eng;
  generate
    for (eng = 0; eng < ENG; eng = eng + 1) begin : g_cmd
      wire [CMD_W-1:0] cmd_out_data;
      // verilator lint_off UNUSEDSIGNAL
      // fill levels are not needed, the ready outputs cover them
      wire [$clog2(CMD_DEPTH+1)-1:0] cmd_count;
      // verilator lint_on UNUSEDSIGNAL

      en_fifo #(
          .WIDTH(CMD_W),
          .DEPTH(CMD_DEPTH)
      ) u_cmd_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (cmd_push && (split_blk_eng == eng)),
          .in_ready (cmd_in_ready[eng]),
          .in_data  ({split_job, cmd_eop, cmd_len, cmd_addr}),
          .out_valid(rd_cmd_valid[eng]),
          .out_ready(rd_cmd_ready[eng]),
          .out_data (cmd_out_data),
          .count    (cmd_count)
      );


      assign rd_cmd_addr[eng*ADDR_W+:ADDR_W] = cmd_out_data[ADDR_W-1:0];
      assign rd_cmd_len[eng*EN_RD_LEN_W+:EN_RD_LEN_W] = {
        {(EN_RD_LEN_W - BLK_W) {1'b0}}, cmd_out_data[CMD_LEN_LO+:BLK_W]
      };
      assign rd_cmd_job[eng*JOB_W+:JOB_W] = cmd_out_data[CMD_JOB_LO+:JOB_W];
      assign rd_cmd_eop[eng] = cmd_out_data[CMD_EOP];
      assign rd_cmd_tagged[eng] = 1'b1;
    end
  endgenerate

endmodule

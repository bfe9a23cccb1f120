module en_hfc (
    input clk,
    input rst_n,

    // plans from en_tier
    input         pin_valid,
    output        pin_ready,
    input  [ 3:0] pin_job,
    input  [ 4:0] pin_k,
    input  [ 2:0] pin_m,
    input  [ 2:0] pin_profile,
    input  [ 1:0] pin_unit,
    input  [ 3:0] pin_pool,
    input  [ 1:0] pin_tier,
    input  [ 5:0] pin_policy,
    input  [31:0] pin_len,
    input  [63:0] pin_ctime,
    input  [63:0] pin_rec,
    input         pin_mig,
    input         pin_fmt,

    // plans to en_stripe
    output        pout_valid,
    input         pout_ready,
    output [ 3:0] pout_job,
    output [ 4:0] pout_k,
    output [ 2:0] pout_m,
    output [ 2:0] pout_profile,
    output [ 1:0] pout_unit,
    output [ 3:0] pout_pool,
    output [ 1:0] pout_tier,
    output [ 5:0] pout_policy,
    output [31:0] pout_len,
    output [63:0] pout_ctime,
    output [63:0] pout_rec,
    output        pout_mig,
    output        pout_fmt,

    // objects of PUTs from en_merge
    input          obj_valid,
    output         obj_ready,
    input  [255:0] obj_data,
    input  [  5:0] obj_bytes,
    input          obj_last,
    input  [  3:0] obj_job,
    // verilator lint_off UNUSEDSIGNAL
    // clen is recounted from the bytes emitted
    input  [ 31:0] obj_clen,
    // verilator lint_on UNUSEDSIGNAL

    // objects of MIGRATEs from en_get
    input          mobj_valid,
    output         mobj_ready,
    input  [255:0] mobj_data,
    input  [  5:0] mobj_bytes,
    input          mobj_last,
    input  [  3:0] mobj_job,
    // verilator lint_off UNUSEDSIGNAL
    input  [ 31:0] mobj_clen,
    // verilator lint_on UNUSEDSIGNAL

    // objects to en_stripe
    output         sobj_valid,
    input          sobj_ready,
    output [255:0] sobj_data,
    output [  5:0] sobj_bytes,
    output         sobj_last,
    output [  3:0] sobj_job,
    output [ 31:0] sobj_clen,
    output         smobj_valid,
    input          smobj_ready,
    output [255:0] smobj_data,
    output [  5:0] smobj_bytes,
    output         smobj_last,
    output [  3:0] smobj_job,
    output [ 31:0] smobj_clen,

    output [3:0] busy
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer JOB_W = EN_JOB_W;
  localparam integer LEN_W = EN_BHDR_SLEN_W;
  localparam integer WORD_W = 256;
  localparam integer WIN_W = 3 * WORD_W;
  localparam [6:0] WIN_ROOM = 7'd64;
  localparam integer BYTES_W = 6;
  localparam integer COUNT_W = 7;
  localparam integer ADDR_W = 11;
  localparam integer BUF_WORDS = 2048;
  localparam integer HDR_W = 8 * EN_HDR_BYTES;
  localparam integer SLENS_W = 16 * EN_ARC_STREAMS;
  localparam [LEN_W-1:0] BLOCK_MAX = 17'd65536;
  localparam [BYTES_W-1:0] WORD_FULL = 6'd32;
  localparam [BYTES_W-1:0] HDR_BYTES = EN_HDR_BYTES[BYTES_W-1:0];

  localparam integer PLAN_W = 4 + 5 + 3 + 3 + 2 + 4 + 2 + 6 + 32 + 64 + 64 + 1 + 1;
  localparam integer PASS_W = WORD_W + BYTES_W + 2;
  localparam integer FILL_Q_W = WORD_W + BYTES_W + 3;
  localparam integer TICKET_W = 2 + JOB_W;
  localparam integer CMD_W = 3 + HDR_W + LEN_W + LEN_W;

  localparam [2:0] FR_HDR = 3'd0;
  localparam [2:0] FR_CODE = 3'd1;
  localparam [2:0] FR_PASS = 3'd2;
  localparam [2:0] FR_REST = 3'd3;
  localparam [2:0] FR_PAD = 3'd4;

  // plan queue
  wire              plan_in_ready;
  wire              order_in_ready;
  wire              order_valid;
  wire              order_pop;
  wire [       1:0] order_data;
  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs and the read accounting cover them
  wire [       1:0] plan_count;
  wire [       2:0] order_count;
  wire [       2:0] pass_count;
  wire [       3:0] ticket_count;
  wire [       1:0] fillq_count;
  wire [       1:0] resq_count;
  wire [       1:0] seqq_count;
  wire [       2:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL
  wire              plan_take = pin_valid && pin_ready;

  assign pin_ready = plan_in_ready && order_in_ready;

  en_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(2)
  ) u_plan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_take),
      .in_ready (plan_in_ready),
      .in_data  ({pin_job, pin_k, pin_m, pin_profile, pin_unit, pin_pool, pin_tier, pin_policy,
                  pin_len, pin_ctime, pin_rec, pin_mig, pin_fmt}),
      .out_valid(pout_valid),
      .out_ready(pout_ready),
      .out_data ({pout_job, pout_k, pout_m, pout_profile, pout_unit, pout_pool, pout_tier,
                  pout_policy, pout_len, pout_ctime, pout_rec, pout_mig, pout_fmt}),
      .count    (plan_count)
  );

  // mig and fmt of each plan, for the object side
  en_fifo #(
      .WIDTH(2),
      .DEPTH(4)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_take),
      .in_ready (order_in_ready),
      .in_data  ({pin_mig, pin_fmt}),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_data),
      .count    (order_count)
  );

  // object source
  wire               cur_mig = order_data[1];
  wire               cur_fmt = order_data[0];
  wire               src_valid = order_valid && (cur_mig ? mobj_valid : obj_valid);
  wire [ WORD_W-1:0] src_data = cur_mig ? mobj_data : obj_data;
  wire [BYTES_W-1:0] src_bytes = cur_mig ? mobj_bytes : obj_bytes;
  wire               src_last = cur_mig ? mobj_last : obj_last;
  wire [  JOB_W-1:0] src_job = cur_mig ? mobj_job : obj_job;
  wire               src_room;
  wire               src_take = src_valid && src_room;

  assign obj_ready  = src_room && !cur_mig;
  assign mobj_ready = src_room && cur_mig;

  // queues between framing and output
  wire               pass_in_valid;
  wire               pass_in_ready;
  wire [ PASS_W-1:0] pass_in_data;
  wire               pass_out_valid;
  wire               pass_out_ready;
  wire [ PASS_W-1:0] pass_out_data;
  wire               ticket_in_valid;
  wire               ticket_in_ready;
  wire [TICKET_W-1:0] ticket_in_data;
  wire               ticket_out_valid;
  wire               ticket_out_ready;
  wire [TICKET_W-1:0] ticket_out_data;
  wire               fillq_in_valid;
  wire               fillq_in_ready;
  wire [FILL_Q_W-1:0] fillq_in_data;
  wire [FILL_Q_W-1:0] fillq_out_data;

  // block buffer records
  reg  [        1:0] bb_busy;
  reg  [        1:0] bb_filled;
  reg  [        1:0] bb_res;
  reg  [        1:0] bb_abort;
  reg  [        1:0] bb_obj_last;
  reg  [        1:0] bb_keep;
  reg  [  HDR_W-1:0] bb_hdr      [0:1];
  reg  [  LEN_W-1:0] bb_got      [0:1];
  reg  [       31:0] bb_crc      [0:1];
  reg  [  LEN_W-1:0] bb_lit      [0:1];
  reg  [  LEN_W-1:0] bb_seq      [0:1];
  reg  [  LEN_W-1:0] bb_plen     [0:1];
  reg  [SLENS_W-1:0] bb_slen     [0:1];

  // code side
  wire         blk_valid;
  wire         blk_ready;
  wire         blk_raw;
  wire [LEN_W-1:0] blk_len;
  wire         tab_free;
  wire         tab_valid;
  wire         tab_cls;
  wire [  7:0] tab_sym;
  wire [  3:0] tab_len;
  wire [ 10:0] tab_code;
  wire         res_valid;
  wire         res_ready;
  wire         res_parse;
  wire         res_keep;
  wire [LEN_W-1:0] res_lit;
  wire [LEN_W-1:0] res_seq;
  wire [LEN_W-1:0] res_plen;
  wire [SLENS_W-1:0] res_slen;

  wire       resq_valid;
  wire       resq_buf;
  wire       resq_in_ready;
  wire       seqq_valid;
  wire       seqq_buf;
  wire       seqq_in_ready;
  wire       seqq_pop;

  // framing window
  reg  [  WIN_W-1:0] win_data;
  reg  [COUNT_W-1:0] win_count;
  reg                win_last;
  reg  [        2:0] fr_state;
  reg  [  LEN_W-1:0] fr_remain;
  reg  [  LEN_W-1:0] fr_got;
  reg                fr_buf;
  reg  [ ADDR_W-1:0] fr_word;
  reg                fr_first;
  reg  [  JOB_W-1:0] fr_job;

  wire [  HDR_W-1:0] hdr_word = win_data[HDR_W-1:0];
  wire [  LEN_W-1:0] hdr_slen = hdr_word[LEN_W-1:0];
  wire               hdr_arc = hdr_word[EN_BHDR_ARC];
  wire               hdr_raw = hdr_word[EN_BHDR_RAW];
  wire               hdr_bad = (hdr_slen == {LEN_W{1'b0}}) || (hdr_slen > BLOCK_MAX) ||
                               (hdr_arc && hdr_raw);
  wire               hdr_have = (win_count >= {1'b0, HDR_BYTES});
  wire               hdr_code = !hdr_bad && !hdr_arc;
  wire               buf_free = !(&bb_busy);
  wire               buf_pick = bb_busy[0];

  wire [BYTES_W-1:0] rem_cap = (fr_remain >= {11'd0, WORD_FULL}) ? WORD_FULL : fr_remain[BYTES_W-1:0];
  wire [BYTES_W-1:0] cnt_cap = (win_count >= {1'b0, WORD_FULL}) ? WORD_FULL : win_count[BYTES_W-1:0];
  wire [BYTES_W-1:0] seg_cap = (cnt_cap < rem_cap) ? cnt_cap : rem_cap;
  wire               win_some = (win_count != {COUNT_W{1'b0}});

  wire               fmt_pass = order_valid && !cur_fmt && (fr_state == FR_HDR);

  reg                fr_go;
  reg  [BYTES_W-1:0] fr_k;
  reg                fr_to_pass;
  reg                fr_to_fill;
  reg                fr_pad;
  reg                fr_ticket;
  reg                fr_ticket_block;
  reg                fr_blk;

  wire               obj_end = fr_go && win_last && ({1'b0, fr_k} == win_count);
  wire               seg_done = (fr_remain == {11'd0, fr_k});

  // a block cut short by the end of its object still gets whole fill words, so the code side
  // sees the length it was announced
  wire [BYTES_W-1:0] fill_k = obj_end ? rem_cap : fr_k;
  wire               fill_done = (fr_remain == {11'd0, fill_k});

  always @(*) begin
    fr_go           = 1'b0;
    fr_k            = {BYTES_W{1'b0}};
    fr_to_pass      = 1'b0;
    fr_to_fill      = 1'b0;
    fr_pad          = 1'b0;
    fr_ticket       = 1'b0;
    fr_ticket_block = 1'b0;
    fr_blk          = 1'b0;
    case (fr_state)
      FR_HDR: begin
        if (order_valid && cur_fmt && hdr_have) begin
          fr_k = HDR_BYTES;
          if (hdr_code) begin
            fr_blk          = buf_free && ticket_in_ready && resq_in_ready && seqq_in_ready;
            fr_go           = fr_blk && blk_ready;
            fr_ticket       = fr_go;
            fr_ticket_block = 1'b1;
          end else begin
            fr_go      = pass_in_ready && ticket_in_ready;
            fr_to_pass = fr_go;
            fr_ticket  = fr_go;
          end
        end else if (order_valid && cur_fmt && win_last) begin
          fr_k       = win_count[BYTES_W-1:0];
          fr_go      = pass_in_ready && ticket_in_ready;
          fr_to_pass = fr_go;
          fr_ticket  = fr_go;
        end
      end
      FR_CODE: begin
        fr_k       = seg_cap;
        fr_go      = fillq_in_ready && win_some &&
                     ((win_count >= {1'b0, rem_cap}) || win_last);
        fr_to_fill = fr_go;
      end
      FR_PASS: begin
        fr_k       = seg_cap;
        fr_go      = pass_in_ready && win_some;
        fr_to_pass = fr_go;
      end
      FR_REST: begin
        fr_k       = cnt_cap;
        fr_go      = pass_in_ready && win_some && ((win_count >= {1'b0, WORD_FULL}) || win_last);
        fr_to_pass = fr_go;
      end
      FR_PAD: begin
        fr_k   = rem_cap;
        fr_pad = fillq_in_ready;
      end
      default: begin
        fr_go = 1'b0;
      end
    endcase
  end

  // window shift and refill
  wire [  BYTES_W-1:0] pop_k = fr_go ? fr_k : {BYTES_W{1'b0}};
  wire [  COUNT_W-1:0] count_after = win_count - {1'b0, pop_k};
  wire [   WORD_W-1:0] src_mask = ~({WORD_W{1'b1}} << {src_bytes, 3'b000});
  wire [   WORD_W-1:0] chunk_mask = ~({WORD_W{1'b1}} << {fr_k, 3'b000});
  wire [   WORD_W-1:0] chunk_data = win_data[WORD_W-1:0] & chunk_mask;
  // the window holds three words and takes one while two are free, so obj_ready and mobj_ready
  // come from registered state and not from the header decode behind the pop
  wire                 win_push = order_valid && cur_fmt && !win_last && (fr_state != FR_PAD) &&
                                  (win_count <= WIN_ROOM);
  wire                 fmt_take = fmt_pass && pass_in_ready && (ticket_in_ready || !fr_first);

  assign src_room = win_push || fmt_take;

  wire obj_done = obj_end || (src_take && fmt_pass && src_last);

  assign order_pop = obj_done;

  // lanes at and above the count are cleared, so the new word can be merged with an or
  wire [WIN_W-1:0] win_kept = (win_data >> {pop_k, 3'b000}) &
                              ~({WIN_W{1'b1}} << {count_after, 3'b000});

  always @(posedge clk) begin
    if (src_take && cur_fmt) begin
      win_data <= win_kept | ({{(WIN_W - WORD_W) {1'b0}}, src_data & src_mask} << {count_after, 3'b000});
    end else if (fr_go) begin
      win_data <= win_kept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count <= {COUNT_W{1'b0}};
      win_last  <= 1'b0;
      fr_first  <= 1'b1;
      fr_job    <= {JOB_W{1'b0}};
    end else begin
      win_count <= count_after + ((src_take && cur_fmt) ? {1'b0, src_bytes} : {COUNT_W{1'b0}});
      if (obj_done) begin
        win_last <= 1'b0;
        fr_first <= 1'b1;
      end else if (src_take) begin
        win_last <= cur_fmt && src_last;
        fr_first <= 1'b0;
      end
      if (src_take && fr_first) begin
        fr_job <= src_job;
      end
    end
  end

  // framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_state  <= FR_HDR;
      fr_remain <= {LEN_W{1'b0}};
      fr_got    <= {LEN_W{1'b0}};
      fr_buf    <= 1'b0;
      fr_word   <= {ADDR_W{1'b0}};
    end else begin
      case (fr_state)
        FR_HDR: begin
          if (fr_go && hdr_have) begin
            fr_remain <= hdr_slen;
            fr_got    <= {LEN_W{1'b0}};
            fr_word   <= {ADDR_W{1'b0}};
            if (hdr_code) begin
              fr_buf   <= buf_pick;
              fr_state <= obj_end ? FR_PAD : FR_CODE;
            end else if (!obj_end) begin
              fr_state <= hdr_bad ? FR_REST : FR_PASS;
            end
          end
        end
        FR_CODE: begin
          if (fr_go) begin
            fr_remain <= fr_remain - {11'd0, fill_k};
            fr_got    <= fr_got + {11'd0, fr_k};
            fr_word   <= fr_word + 1'b1;
            if (fill_done) begin
              fr_state <= FR_HDR;
            end else if (obj_end) begin
              fr_state <= FR_PAD;
            end
          end
        end
        FR_PASS: begin
          if (fr_go) begin
            fr_remain <= fr_remain - {11'd0, fr_k};
            if (seg_done || obj_end) begin
              fr_state <= FR_HDR;
            end
          end
        end
        FR_REST: begin
          if (obj_end) begin
            fr_state <= FR_HDR;
          end
        end
        FR_PAD: begin
          if (fr_pad) begin
            fr_remain <= fr_remain - {11'd0, fr_k};
            if (seg_done) begin
              fr_state <= FR_HDR;
            end
          end
        end
        default: fr_state <= FR_HDR;
      endcase
    end
  end

  // pass words
  wire pass_seg_end = (fr_state == FR_PASS) ? (seg_done || obj_end) : obj_end;

  assign pass_in_valid = fr_to_pass || (fmt_take && src_valid);
  assign pass_in_data  = fmt_pass ? {src_data, src_bytes, src_last, src_last} :
                         {chunk_data, fr_k, pass_seg_end, obj_end};

  en_fifo #(
      .WIDTH(PASS_W),
      .DEPTH(4)
  ) u_pass_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pass_in_valid),
      .in_ready (pass_in_ready),
      .in_data  (pass_in_data),
      .out_valid(pass_out_valid),
      .out_ready(pass_out_ready),
      .out_data (pass_out_data),
      .count    (pass_count)
  );

  // output order: a pass segment or the next block
  assign ticket_in_valid = fr_ticket || (fmt_take && src_valid && fr_first);
  assign ticket_in_data  = {fr_ticket_block && !fmt_pass, cur_mig, fr_first ? src_job : fr_job};

  en_fifo #(
      .WIDTH(TICKET_W),
      .DEPTH(8)
  ) u_ticket_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ticket_in_valid),
      .in_ready (ticket_in_ready),
      .in_data  (ticket_in_data),
      .out_valid(ticket_out_valid),
      .out_ready(ticket_out_ready),
      .out_data (ticket_out_data),
      .count    (ticket_count)
  );

  // blocks to code
  wire blk_take = fr_blk && blk_ready;

  assign blk_valid = fr_blk;
  assign blk_raw   = hdr_raw;
  assign blk_len   = hdr_slen;

  wire fill_end = fr_to_fill ? fill_done : (fr_pad && seg_done);
  wire block_filled = (fr_to_fill && (seg_done || obj_end)) ||
                      ((fr_state == FR_HDR) && fr_go && hdr_have && hdr_code && obj_end);
  wire filled_buf = (fr_state == FR_HDR) ? buf_pick : fr_buf;

  assign fillq_in_valid = fr_to_fill || fr_pad;
  assign fillq_in_data  = {fr_to_fill ? chunk_data : {WORD_W{1'b0}}, fill_k, fr_pad, fill_end, fr_buf};

  wire fill_valid;
  wire fill_ready;
  wire [WORD_W-1:0] fill_data = fillq_out_data[FILL_Q_W-1-:WORD_W];
  wire [BYTES_W-1:0] fill_bytes = fillq_out_data[3+:BYTES_W];
  wire fill_is_pad = fillq_out_data[2];
  wire fill_is_end = fillq_out_data[1];
  wire fill_buf = fillq_out_data[0];

  en_fifo #(
      .WIDTH(FILL_Q_W),
      .DEPTH(2)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fillq_in_valid),
      .in_ready (fillq_in_ready),
      .in_data  (fillq_in_data),
      .out_valid(fill_valid),
      .out_ready(fill_ready),
      .out_data (fillq_out_data),
      .count    (fillq_count)
  );

  // source form crc
  reg  [31:0] crc_state;
  wire [31:0] crc_next;

  en_crc32c_32 u_crc (
      .crc_in (crc_state),
      .data   (fill_data),
      .bytes  (fill_is_pad ? {BYTES_W{1'b0}} : fill_bytes),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state <= 32'hFFFFFFFF;
    end else if (fill_valid && fill_ready) begin
      crc_state <= fill_is_end ? 32'hFFFFFFFF : crc_next;
    end
  end

  always @(posedge clk) begin
    if (fill_valid && fill_ready && fill_is_end) begin
      bb_crc[fill_buf] <= ~crc_next;
    end
  end

  en_hfc_code u_code (
      .clk       (clk),
      .rst_n     (rst_n),
      .blk_valid (blk_valid),
      .blk_ready (blk_ready),
      .blk_raw   (blk_raw),
      .blk_len   (blk_len),
      .fill_valid(fill_valid),
      .fill_ready(fill_ready),
      .fill_data (fill_data),
      .fill_bytes(fill_bytes),
      .tab_free  (tab_free),
      .tab_valid (tab_valid),
      .tab_cls   (tab_cls),
      .tab_sym   (tab_sym),
      .tab_len   (tab_len),
      .tab_code  (tab_code),
      .res_valid (res_valid),
      .res_ready (res_ready),
      .res_parse (res_parse),
      .res_keep  (res_keep),
      .res_lit   (res_lit),
      .res_seq   (res_seq),
      .res_plen  (res_plen),
      .res_slen  (res_slen)
  );

  // results and sequencing keep block order
  wire       res_take = res_valid && res_ready;

  assign res_ready = resq_valid;

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blk_take),
      .in_ready (resq_in_ready),
      .in_data  (buf_pick),
      .out_valid(resq_valid),
      .out_ready(res_take),
      .out_data (resq_buf),
      .count    (resq_count)
  );

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blk_take),
      .in_ready (seqq_in_ready),
      .in_data  (buf_pick),
      .out_valid(seqq_valid),
      .out_ready(seqq_pop),
      .out_data (seqq_buf),
      .count    (seqq_count)
  );

  // encoder and output buffers
  wire         enc_start_valid;
  wire         enc_start_ready;
  wire         enc_src_rd;
  wire [ADDR_W-1:0] enc_src_addr;
  wire         enc_dst_wr;
  wire [ADDR_W-1:0] enc_dst_addr;
  wire [WORD_W-1:0] enc_dst_data;
  wire         enc_done;
  wire         enc_busy;
  reg          enc_buf;
  reg          enc_ob;
  reg  [  1:0] ob_busy;
  reg  [  1:0] ob_full;
  reg          ob_next;
  reg  [SLENS_W-1:0] ob_slen [0:1];
  reg  [WORD_W-1:0] bb_rdata_sel;

  wire cmd_in_ready;
  wire cmd_in_valid;
  wire seq_keep = bb_keep[seqq_buf] && !bb_abort[seqq_buf];
  wire seq_ready = seqq_valid && bb_res[seqq_buf] && cmd_in_ready;

  assign enc_start_valid = seq_ready && seq_keep && !ob_busy[ob_next];
  assign seqq_pop        = seq_ready && (seq_keep ? (enc_start_ready && !ob_busy[ob_next]) : 1'b1);
  assign cmd_in_valid    = seqq_pop;

  en_hfc_enc u_enc (
      .clk        (clk),
      .rst_n      (rst_n),
      .tab_valid  (tab_valid),
      .tab_cls    (tab_cls),
      .tab_sym    (tab_sym),
      .tab_len    (tab_len),
      .tab_code   (tab_code),
      .tab_free   (tab_free),
      .bank_load  (res_take && res_keep && !bb_abort[resq_buf]),
      .start_valid(enc_start_valid),
      .start_ready(enc_start_ready),
      .start_raw  (bb_hdr[seqq_buf][EN_BHDR_RAW]),
      .start_len  (bb_got[seqq_buf]),
      .start_lit  (bb_lit[seqq_buf]),
      .start_seq  (bb_seq[seqq_buf]),
      .start_plen (bb_plen[seqq_buf]),
      .start_slen (bb_slen[seqq_buf]),
      .start_hcrc (bb_hdr[seqq_buf][HDR_W-1:EN_BHDR_CRC]),
      .start_crc  (bb_crc[seqq_buf]),
      .src_rd     (enc_src_rd),
      .src_addr   (enc_src_addr),
      .src_data   (bb_rdata_sel),
      .dst_wr     (enc_dst_wr),
      .dst_addr   (enc_dst_addr),
      .dst_data   (enc_dst_data),
      .done       (enc_done),
      .busy       (enc_busy)
  );

  // records
  wire drain_free_bb;
  wire drain_free_ob;
  wire dr_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bb_busy     <= 2'b00;
      bb_filled   <= 2'b00;
      bb_res      <= 2'b00;
      bb_abort    <= 2'b00;
      bb_obj_last <= 2'b00;
      bb_keep     <= 2'b00;
      ob_busy     <= 2'b00;
      ob_full     <= 2'b00;
      ob_next     <= 1'b0;
      enc_buf     <= 1'b0;
      enc_ob      <= 1'b0;
    end else begin
      if (blk_take) begin
        bb_busy[buf_pick]     <= 1'b1;
        bb_filled[buf_pick]   <= 1'b0;
        bb_res[buf_pick]      <= 1'b0;
        bb_abort[buf_pick]    <= 1'b0;
        bb_obj_last[buf_pick] <= 1'b0;
      end
      if (block_filled) begin
        bb_filled[filled_buf]   <= 1'b1;
        bb_abort[filled_buf]    <= !seg_done || (fr_state == FR_HDR);
        bb_obj_last[filled_buf] <= obj_end;
      end
      if (res_take) begin
        bb_res[resq_buf]  <= 1'b1;
        bb_keep[resq_buf] <= res_keep && res_parse;
      end
      if (enc_start_valid && enc_start_ready) begin
        enc_buf          <= seqq_buf;
        enc_ob           <= ob_next;
        ob_busy[ob_next] <= 1'b1;
        ob_next          <= !ob_next;
      end
      if (enc_done) begin
        bb_busy[enc_buf] <= 1'b0;
        ob_full[enc_ob]  <= 1'b1;
      end
      if (drain_free_bb) begin
        bb_busy[dr_buf] <= 1'b0;
      end
      if (drain_free_ob) begin
        ob_busy[dr_buf] <= 1'b0;
        ob_full[dr_buf] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (blk_take) begin
      bb_hdr[buf_pick] <= hdr_word;
    end
    if (block_filled) begin
      bb_got[filled_buf] <= (fr_state == FR_CODE) ? fr_got + {11'd0, fr_k} : {LEN_W{1'b0}};
    end
    if (res_take) begin
      bb_lit[resq_buf]  <= res_lit;
      bb_seq[resq_buf]  <= res_seq;
      bb_plen[resq_buf] <= res_plen;
      bb_slen[resq_buf] <= res_slen;
    end
    if (enc_start_valid && enc_start_ready) begin
      ob_slen[ob_next] <= bb_slen[seqq_buf];
    end
  end

  // drain commands in block order
  wire             cmd_valid;
  wire             cmd_pop;
  wire [CMD_W-1:0] cmd_data;
  wire             cmd_coded = cmd_data[CMD_W-1];
  wire             cmd_idx = cmd_data[CMD_W-2];
  wire             cmd_obj_last = cmd_data[CMD_W-3];
  wire [HDR_W-1:0] cmd_hdr = cmd_data[2*LEN_W+:HDR_W];
  wire [LEN_W-1:0] cmd_got = cmd_data[LEN_W+:LEN_W];
  wire [LEN_W-1:0] cmd_plen = cmd_data[LEN_W-1:0];

  en_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(4)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_in_valid),
      .in_ready (cmd_in_ready),
      .in_data  ({seq_keep, seq_keep ? ob_next : seqq_buf, bb_obj_last[seqq_buf], bb_hdr[seqq_buf],
                  bb_got[seqq_buf], bb_plen[seqq_buf]}),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop),
      .out_data (cmd_data),
      .count    (cmd_count)
  );

  // block and output buffers
  wire                dr_rd_block;
  wire                dr_rd_out;
  wire [  ADDR_W-1:0] dr_addr;
  wire                dr_busy;
  wire [2*WORD_W-1:0] bb_rdata;
  wire [2*WORD_W-1:0] ob_rdata;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buf
      wire bb_fill_wr = fr_to_fill && (fr_buf == b);
      wire bb_enc_rd = enc_src_rd && (enc_buf == b);
      wire bb_dr_rd = dr_rd_block && (dr_buf == b);
      wire ob_enc_wr = enc_dst_wr && (enc_ob == b);
      wire ob_dr_rd = dr_rd_out && (dr_buf == b);

      en_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BUF_WORDS)
      ) u_block_ram (
          .clk  (clk),
          .en   (bb_fill_wr || bb_enc_rd || bb_dr_rd),
          .we   (bb_fill_wr),
          .addr (bb_fill_wr ? fr_word : (bb_enc_rd ? enc_src_addr : dr_addr)),
          .wdata(chunk_data),
          .rdata(bb_rdata[WORD_W*b+:WORD_W])
      );

      en_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BUF_WORDS)
      ) u_out_ram (
          .clk  (clk),
          .en   (ob_enc_wr || ob_dr_rd),
          .we   (ob_enc_wr),
          .addr (ob_enc_wr ? enc_dst_addr : dr_addr),
          .wdata(enc_dst_data),
          .rdata(ob_rdata[WORD_W*b+:WORD_W])
      );
    end
  endgenerate

  always @(*) begin
    bb_rdata_sel = bb_rdata[WORD_W*enc_buf+:WORD_W];
  end

  // drain
  en_hfc_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .ticket_valid (ticket_out_valid),
      .ticket_ready (ticket_out_ready),
      .ticket_block (ticket_out_data[TICKET_W-1]),
      .ticket_mig   (ticket_out_data[JOB_W]),
      .ticket_job   (ticket_out_data[JOB_W-1:0]),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_pop),
      .cmd_coded    (cmd_coded),
      .cmd_buf      (cmd_idx),
      .cmd_obj_last (cmd_obj_last),
      .cmd_hdr      (cmd_hdr),
      .cmd_got      (cmd_got),
      .cmd_plen     (cmd_plen),
      .pass_valid   (pass_out_valid),
      .pass_ready   (pass_out_ready),
      .pass_data    (pass_out_data[PASS_W-1-:WORD_W]),
      .pass_bytes   (pass_out_data[2+:BYTES_W]),
      .pass_seg_end (pass_out_data[1]),
      .pass_obj_last(pass_out_data[0]),
      .rd_block     (dr_rd_block),
      .rd_out       (dr_rd_out),
      .rd_buf       (dr_buf),
      .rd_addr      (dr_addr),
      .block_rdata  (bb_rdata),
      .out_rdata    (ob_rdata),
      .out_full     (ob_full),
      .out_slen     ({ob_slen[1], ob_slen[0]}),
      .free_block   (drain_free_bb),
      .free_out     (drain_free_ob),
      .sobj_valid   (sobj_valid),
      .sobj_ready   (sobj_ready),
      .sobj_data    (sobj_data),
      .sobj_bytes   (sobj_bytes),
      .sobj_last    (sobj_last),
      .sobj_job     (sobj_job),
      .sobj_clen    (sobj_clen),
      .smobj_valid  (smobj_valid),
      .smobj_ready  (smobj_ready),
      .smobj_data   (smobj_data),
      .smobj_bytes  (smobj_bytes),
      .smobj_last   (smobj_last),
      .smobj_job    (smobj_job),
      .smobj_clen   (smobj_clen),
      .busy         (dr_busy)
  );

  assign busy = {dr_busy, enc_busy, |(bb_filled & ~bb_res & bb_busy),
                 (fr_state == FR_CODE) || (fr_state == FR_PAD) || fill_valid};

endmodule

module en_hfc (
    input clk,
    input rst_n,

    // plans from en_tier
    input         pin_valid,
    output        pin_ready,
    input  [ 3:0] pin_job,
    input  [ 4:0] pin_k,
    input  [ 2:0] pin_m,
    input  [ 2:0] pin_l,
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
    output [ 2:0] pout_l,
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

  localparam integer PLAN_W = 4 + 5 + 3 + 3 + 3 + 2 + 4 + 2 + 6 + 32 + 64 + 64 + 1 + 1;
  localparam integer PASS_W = WORD_W + BYTES_W + 2;
  localparam integer FILL_Q_W = WORD_W + BYTES_W + 3;
  localparam integer TICKET_W = 2 + JOB_W;
  localparam integer CMD_W = 3 + HDR_W + LEN_W + LEN_W;

  localparam [2:0] FRAME_HDR = 3'd0;
  localparam [2:0] FRAME_CODE = 3'd1;
  localparam [2:0] FRAME_PASS = 3'd2;
  localparam [2:0] FRAME_REST = 3'd3;
  localparam [2:0] FRAME_PAD = 3'd4;

  // plan queue
  wire       plan_in_ready;
  wire       order_in_ready;
  wire       order_valid;
  wire       order_fifo_valid;
  wire       order_fifo_ready;
  wire [1:0] order_fifo_data;
  wire       order_pop;
  wire [1:0] order_data;
  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs and the read accounting cover them
  wire [1:0] plan_count;
  wire [2:0] order_count;
  wire [2:0] pass_count;
  wire [3:0] ticket_count;
  wire [1:0] fill_q_count;
  wire [1:0] res_order_count;
  wire [1:0] run_order_count;
  wire [2:0] cmd_count;
  // verilator lint_on UNUSEDSIGNAL
  wire       plan_take = pin_valid && pin_ready;

  assign pin_ready = plan_in_ready && order_in_ready;

  en_fifo #(
      .WIDTH(PLAN_W),
      .DEPTH(2)
  ) u_plan_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(plan_take),
      .in_ready(plan_in_ready),
      .in_data({
        pin_job,
        pin_k,
        pin_m,
        pin_l,
        pin_profile,
        pin_unit,
        pin_pool,
        pin_tier,
        pin_policy,
        pin_len,
        pin_ctime,
        pin_rec,
        pin_mig,
        pin_fmt
      }),
      .out_valid(pout_valid),
      .out_ready(pout_ready),
      .out_data({
        pout_job,
        pout_k,
        pout_m,
        pout_l,
        pout_profile,
        pout_unit,
        pout_pool,
        pout_tier,
        pout_policy,
        pout_len,
        pout_ctime,
        pout_rec,
        pout_mig,
        pout_fmt
      }),
      .count(plan_count)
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
      .out_valid(order_fifo_valid),
      .out_ready(order_fifo_ready),
      .out_data (order_fifo_data),
      .count    (order_count)
  );

  // the head plan sits in flops, because the source choice reaches obj_ready and mobj_ready
  en_pipe #(
      .WIDTH(2)
  ) u_order_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_fifo_valid),
      .in_ready (order_fifo_ready),
      .in_data  (order_fifo_data),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_data)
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
  wire pass_in_valid;
  wire pass_in_ready;
  wire [PASS_W-1:0] pass_in_data;
  wire pass_out_valid;
  wire pass_out_ready;
  wire [PASS_W-1:0] pass_out_data;
  wire ticket_in_valid;
  wire ticket_in_ready;
  wire [TICKET_W-1:0] ticket_in_data;
  wire ticket_out_valid;
  wire ticket_out_ready;
  wire [TICKET_W-1:0] ticket_out_data;
  wire fill_q_in_valid;
  wire fill_q_in_ready;
  wire [FILL_Q_W-1:0] fill_q_in_data;
  wire [FILL_Q_W-1:0] fill_q_out_data;

  // block buffer records
  reg [1:0] block_busy;
  reg [1:0] block_filled;
  reg [1:0] block_result;
  reg [1:0] block_cut;
  reg [1:0] block_obj_last;
  reg [1:0] block_keep;
  reg [HDR_W-1:0] block_hdr[0:1];
  reg [LEN_W-1:0] block_got[0:1];
  reg [31:0] block_crc[0:1];
  reg [LEN_W-1:0] block_lit[0:1];
  reg [LEN_W-1:0] block_seq[0:1];
  reg [LEN_W-1:0] block_plen[0:1];
  reg [SLENS_W-1:0] block_slen[0:1];

  // code side
  wire blk_valid;
  wire blk_ready;
  wire blk_raw;
  wire [LEN_W-1:0] blk_len;
  wire tab_free;
  wire tab_valid;
  wire tab_cls;
  wire [7:0] tab_sym;
  wire [3:0] tab_len;
  wire [10:0] tab_code;
  wire res_valid;
  wire res_ready;
  wire res_parse;
  wire res_keep;
  wire [LEN_W-1:0] res_lit;
  wire [LEN_W-1:0] res_seq;
  wire [LEN_W-1:0] res_plen;
  wire [SLENS_W-1:0] res_slen;

  wire res_order_valid;
  wire res_order_buf;
  wire res_order_in_ready;
  wire run_order_valid;
  wire run_order_buf;
  wire run_order_in_ready;
  wire run_order_pop;

  // framing window
  reg [WIN_W-1:0] win_data;
  reg [COUNT_W-1:0] win_count;
  reg win_last;
  reg [2:0] frame_state;
  reg [LEN_W-1:0] frame_remain;
  reg [LEN_W-1:0] frame_got;
  reg frame_buf;
  reg [ADDR_W-1:0] frame_word;
  reg frame_first;
  reg [JOB_W-1:0] frame_job;

  wire [HDR_W-1:0] hdr_word = win_data[HDR_W-1:0];
  wire [LEN_W-1:0] hdr_slen = hdr_word[LEN_W-1:0];
  wire hdr_arc = hdr_word[EN_BHDR_ARC];
  wire hdr_raw = hdr_word[EN_BHDR_RAW];
  wire hdr_bad = (hdr_slen == {LEN_W{1'b0}}) || (hdr_slen > BLOCK_MAX) || (hdr_arc && hdr_raw);
  wire hdr_have = (win_count >= {1'b0, HDR_BYTES});
  wire hdr_code = !hdr_bad && !hdr_arc;
  wire buf_free = !(&block_busy);
  wire buf_pick = block_busy[0];

  wire [BYTES_W-1:0] rem_cap = (frame_remain >= {11'd0, WORD_FULL}) ? WORD_FULL : frame_remain[BYTES_W-1:0];
  wire [BYTES_W-1:0] cnt_cap = (win_count >= {1'b0, WORD_FULL}) ? WORD_FULL : win_count[BYTES_W-1:0];
  wire [BYTES_W-1:0] seg_cap = (cnt_cap < rem_cap) ? cnt_cap : rem_cap;
  wire win_some = (win_count != {COUNT_W{1'b0}});

  wire fmt_pass = order_valid && !cur_fmt && (frame_state == FRAME_HDR);

  reg frame_go;
  reg [BYTES_W-1:0] frame_step;
  reg frame_to_pass;
  reg frame_to_fill;
  reg frame_pad;
  reg frame_ticket;
  reg frame_ticket_block;
  reg frame_blk;

  wire obj_end = frame_go && win_last && ({1'b0, frame_step} == win_count);
  wire seg_done = (frame_remain == {11'd0, frame_step});

  // a block cut short by the end of its object still gets whole fill words, so the code side
  // sees the length it was announced
  wire [BYTES_W-1:0] fill_k = obj_end ? rem_cap : frame_step;
  wire fill_done = (frame_remain == {11'd0, fill_k});

  always @(*) begin
    frame_go           = 1'b0;
    frame_step         = {BYTES_W{1'b0}};
    frame_to_pass      = 1'b0;
    frame_to_fill      = 1'b0;
    frame_pad          = 1'b0;
    frame_ticket       = 1'b0;
    frame_ticket_block = 1'b0;
    frame_blk          = 1'b0;
    case (frame_state)
      FRAME_HDR: begin
        if (order_valid && cur_fmt && hdr_have) begin
          frame_step = HDR_BYTES;
          if (hdr_code) begin
            frame_blk = buf_free && ticket_in_ready && res_order_in_ready && run_order_in_ready;
            frame_go = frame_blk && blk_ready;
            frame_ticket = frame_go;
            frame_ticket_block = 1'b1;
          end else begin
            frame_go      = pass_in_ready && ticket_in_ready;
            frame_to_pass = frame_go;
            frame_ticket  = frame_go;
          end
        end else if (order_valid && cur_fmt && win_last) begin
          frame_step    = win_count[BYTES_W-1:0];
          frame_go      = pass_in_ready && ticket_in_ready;
          frame_to_pass = frame_go;
          frame_ticket  = frame_go;
        end
      end
      FRAME_CODE: begin
        frame_step    = seg_cap;
        frame_go      = fill_q_in_ready && win_some && ((win_count >= {1'b0, rem_cap}) || win_last);
        frame_to_fill = frame_go;
      end
      FRAME_PASS: begin
        frame_step    = seg_cap;
        frame_go      = pass_in_ready && win_some;
        frame_to_pass = frame_go;
      end
      FRAME_REST: begin
        frame_step    = cnt_cap;
        frame_go      = pass_in_ready && win_some && ((win_count >= {1'b0, WORD_FULL}) || win_last);
        frame_to_pass = frame_go;
      end
      FRAME_PAD: begin
        frame_step = rem_cap;
        frame_pad  = fill_q_in_ready;
      end
      default: begin
        frame_go = 1'b0;
      end
    endcase
  end

  // window shift and refill
  wire [BYTES_W-1:0] pop_k = frame_go ? frame_step : {BYTES_W{1'b0}};
  wire [COUNT_W-1:0] count_after = win_count - {1'b0, pop_k};
  wire [WORD_W-1:0] src_mask = ~({WORD_W{1'b1}} << {src_bytes, 3'b000});
  wire [WORD_W-1:0] chunk_mask = ~({WORD_W{1'b1}} << {frame_step, 3'b000});
  wire [WORD_W-1:0] chunk_data = win_data[WORD_W-1:0] & chunk_mask;
  // the window holds three words and takes one while two are free, so obj_ready and mobj_ready
  // come from registered state and not from the header decode behind the pop
  wire                 win_push = order_valid && cur_fmt && !win_last && (frame_state != FRAME_PAD) &&
                                  (win_count <= WIN_ROOM);
  wire fmt_take = fmt_pass && pass_in_ready && (ticket_in_ready || !frame_first);

  assign src_room = win_push || fmt_take;

  wire obj_done = obj_end || (src_take && fmt_pass && src_last);

  assign order_pop = obj_done;

  // lanes at and above the count are cleared, so the new word can be merged with an or
  wire [WIN_W-1:0] win_kept = (win_data >> {pop_k, 3'b000}) &
                              ~({WIN_W{1'b1}} << {count_after, 3'b000});

  always @(posedge clk) begin
    if (src_take && cur_fmt) begin
      win_data <= win_kept | ({{(WIN_W - WORD_W) {1'b0}}, src_data & src_mask} << {count_after, 3'b000});
    end else if (frame_go) begin
      win_data <= win_kept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count <= {COUNT_W{1'b0}};
      win_last  <= 1'b0;
      frame_first  <= 1'b1;
      frame_job    <= {JOB_W{1'b0}};
    end else begin
      win_count <= count_after + ((src_take && cur_fmt) ? {1'b0, src_bytes} : {COUNT_W{1'b0}});
      if (obj_done) begin
        win_last <= 1'b0;
        frame_first <= 1'b1;
      end else if (src_take) begin
        win_last <= cur_fmt && src_last;
        frame_first <= 1'b0;
      end
      if (src_take && frame_first) begin
        frame_job <= src_job;
      end
    end
  end

  // framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state  <= FRAME_HDR;
      frame_remain <= {LEN_W{1'b0}};
      frame_got    <= {LEN_W{1'b0}};
      frame_buf    <= 1'b0;
      frame_word   <= {ADDR_W{1'b0}};
    end else begin
      case (frame_state)
        FRAME_HDR: begin
          if (frame_go && hdr_have) begin
            frame_remain <= hdr_slen;
            frame_got    <= {LEN_W{1'b0}};
            frame_word   <= {ADDR_W{1'b0}};
            if (hdr_code) begin
              frame_buf   <= buf_pick;
              frame_state <= obj_end ? FRAME_PAD : FRAME_CODE;
            end else if (!obj_end) begin
              frame_state <= hdr_bad ? FRAME_REST : FRAME_PASS;
            end
          end
        end
        FRAME_CODE: begin
          if (frame_go) begin
            frame_remain <= frame_remain - {11'd0, fill_k};
            frame_got    <= frame_got + {11'd0, frame_step};
            frame_word   <= frame_word + 1'b1;
            if (fill_done) begin
              frame_state <= FRAME_HDR;
            end else if (obj_end) begin
              frame_state <= FRAME_PAD;
            end
          end
        end
        FRAME_PASS: begin
          if (frame_go) begin
            frame_remain <= frame_remain - {11'd0, frame_step};
            if (seg_done || obj_end) begin
              frame_state <= FRAME_HDR;
            end
          end
        end
        FRAME_REST: begin
          if (obj_end) begin
            frame_state <= FRAME_HDR;
          end
        end
        FRAME_PAD: begin
          if (frame_pad) begin
            frame_remain <= frame_remain - {11'd0, frame_step};
            if (seg_done) begin
              frame_state <= FRAME_HDR;
            end
          end
        end
        default: frame_state <= FRAME_HDR;
      endcase
    end
  end

  // pass words
  wire pass_seg_end = (frame_state == FRAME_PASS) ? (seg_done || obj_end) : obj_end;

  assign pass_in_valid = frame_to_pass || (fmt_take && src_valid);
  assign pass_in_data  = fmt_pass ? {src_data, src_bytes, src_last, src_last} :
                         {chunk_data, frame_step, pass_seg_end, obj_end};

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
  assign ticket_in_valid = frame_ticket || (fmt_take && src_valid && frame_first);
  assign ticket_in_data = {
    frame_ticket_block && !fmt_pass, cur_mig, frame_first ? src_job : frame_job
  };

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
  wire blk_take = frame_blk && blk_ready;

  assign blk_valid = frame_blk;
  assign blk_raw   = hdr_raw;
  assign blk_len   = hdr_slen;

  wire fill_end = frame_to_fill ? fill_done : (frame_pad && seg_done);
  wire fill_finished = (frame_to_fill && (seg_done || obj_end)) ||
                      ((frame_state == FRAME_HDR) && frame_go && hdr_have && hdr_code && obj_end);
  wire finished_buf = (frame_state == FRAME_HDR) ? buf_pick : frame_buf;

  assign fill_q_in_valid = frame_to_fill || frame_pad;
  assign fill_q_in_data = {
    frame_to_fill ? chunk_data : {WORD_W{1'b0}}, fill_k, frame_pad, fill_end, frame_buf
  };

  wire fill_valid;
  wire fill_ready;
  wire [WORD_W-1:0] fill_data = fill_q_out_data[FILL_Q_W-1-:WORD_W];
  wire [BYTES_W-1:0] fill_bytes = fill_q_out_data[3+:BYTES_W];
  wire fill_is_pad = fill_q_out_data[2];
  wire fill_is_end = fill_q_out_data[1];
  wire fill_buf = fill_q_out_data[0];

  en_fifo #(
      .WIDTH(FILL_Q_W),
      .DEPTH(2)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_q_in_valid),
      .in_ready (fill_q_in_ready),
      .in_data  (fill_q_in_data),
      .out_valid(fill_valid),
      .out_ready(fill_ready),
      .out_data (fill_q_out_data),
      .count    (fill_q_count)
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
      block_crc[fill_buf] <= ~crc_next;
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
  wire res_take = res_valid && res_ready;

  assign res_ready = res_order_valid;

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blk_take),
      .in_ready (res_order_in_ready),
      .in_data  (buf_pick),
      .out_valid(res_order_valid),
      .out_ready(res_take),
      .out_data (res_order_buf),
      .count    (res_order_count)
  );

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blk_take),
      .in_ready (run_order_in_ready),
      .in_data  (buf_pick),
      .out_valid(run_order_valid),
      .out_ready(run_order_pop),
      .out_data (run_order_buf),
      .count    (run_order_count)
  );

  // encoder and output buffers
  wire enc_start_valid;
  wire enc_start_ready;
  wire enc_src_rd;
  wire [ADDR_W-1:0] enc_src_addr;
  wire enc_dst_wr;
  wire [ADDR_W-1:0] enc_dst_addr;
  wire [WORD_W-1:0] enc_dst_data;
  wire enc_done;
  wire enc_busy;
  reg enc_buf;
  reg enc_coded;
  reg [1:0] coded_busy;
  reg [1:0] coded_full;
  reg coded_next;
  reg [SLENS_W-1:0] coded_slen[0:1];
  reg [WORD_W-1:0] block_rdata_enc;

  wire cmd_in_ready;
  wire cmd_in_valid;
  wire run_keep = block_keep[run_order_buf] && !block_cut[run_order_buf];
  wire run_ready = run_order_valid && block_result[run_order_buf] && cmd_in_ready;

  assign enc_start_valid = run_ready && run_keep && !coded_busy[coded_next];
  assign run_order_pop        = run_ready && (run_keep ? (enc_start_ready && !coded_busy[coded_next]) : 1'b1);
  assign cmd_in_valid = run_order_pop;

  en_hfc_enc u_enc (
      .clk        (clk),
      .rst_n      (rst_n),
      .tab_valid  (tab_valid),
      .tab_cls    (tab_cls),
      .tab_sym    (tab_sym),
      .tab_len    (tab_len),
      .tab_code   (tab_code),
      .tab_free   (tab_free),
      .bank_load  (res_take && res_keep && !block_cut[res_order_buf]),
      .start_valid(enc_start_valid),
      .start_ready(enc_start_ready),
      .start_raw  (block_hdr[run_order_buf][EN_BHDR_RAW]),
      .start_len  (block_got[run_order_buf]),
      .start_lit  (block_lit[run_order_buf]),
      .start_seq  (block_seq[run_order_buf]),
      .start_plen (block_plen[run_order_buf]),
      .start_slen (block_slen[run_order_buf]),
      .start_hcrc (block_hdr[run_order_buf][HDR_W-1:EN_BHDR_CRC]),
      .start_crc  (block_crc[run_order_buf]),
      .src_rd     (enc_src_rd),
      .src_addr   (enc_src_addr),
      .src_data   (block_rdata_enc),
      .dst_wr     (enc_dst_wr),
      .dst_addr   (enc_dst_addr),
      .dst_data   (enc_dst_data),
      .done       (enc_done),
      .busy       (enc_busy)
  );

  // records
  wire drain_free_block;
  wire drain_free_coded;
  wire drain_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_busy     <= 2'b00;
      block_filled   <= 2'b00;
      block_result   <= 2'b00;
      block_cut      <= 2'b00;
      block_obj_last <= 2'b00;
      block_keep     <= 2'b00;
      coded_busy     <= 2'b00;
      coded_full     <= 2'b00;
      coded_next     <= 1'b0;
      enc_buf        <= 1'b0;
      enc_coded      <= 1'b0;
    end else begin
      if (blk_take) begin
        block_busy[buf_pick]     <= 1'b1;
        block_filled[buf_pick]   <= 1'b0;
        block_result[buf_pick]   <= 1'b0;
        block_cut[buf_pick]      <= 1'b0;
        block_obj_last[buf_pick] <= 1'b0;
      end
      if (fill_finished) begin
        block_filled[finished_buf]   <= 1'b1;
        block_cut[finished_buf]    <= !seg_done || (frame_state == FRAME_HDR);
        block_obj_last[finished_buf] <= obj_end;
      end
      if (res_take) begin
        block_result[res_order_buf] <= 1'b1;
        block_keep[res_order_buf]   <= res_keep && res_parse;
      end
      if (enc_start_valid && enc_start_ready) begin
        enc_buf                <= run_order_buf;
        enc_coded              <= coded_next;
        coded_busy[coded_next] <= 1'b1;
        coded_next             <= !coded_next;
      end
      if (enc_done) begin
        block_busy[enc_buf]   <= 1'b0;
        coded_full[enc_coded] <= 1'b1;
      end
      if (drain_free_block) begin
        block_busy[drain_buf] <= 1'b0;
      end
      if (drain_free_coded) begin
        coded_busy[drain_buf] <= 1'b0;
        coded_full[drain_buf] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (blk_take) begin
      block_hdr[buf_pick] <= hdr_word;
    end
    if (fill_finished) begin
      block_got[finished_buf] <= (frame_state == FRAME_CODE) ? frame_got + {11'd0, frame_step} : {LEN_W{1'b0}};
    end
    if (res_take) begin
      block_lit[res_order_buf]  <= res_lit;
      block_seq[res_order_buf]  <= res_seq;
      block_plen[res_order_buf] <= res_plen;
      block_slen[res_order_buf] <= res_slen;
    end
    if (enc_start_valid && enc_start_ready) begin
      coded_slen[coded_next] <= block_slen[run_order_buf];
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
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_in_valid),
      .in_ready(cmd_in_ready),
      .in_data({
        run_keep,
        run_keep ? coded_next : run_order_buf,
        block_obj_last[run_order_buf],
        block_hdr[run_order_buf],
        block_got[run_order_buf],
        block_plen[run_order_buf]
      }),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop),
      .out_data(cmd_data),
      .count(cmd_count)
  );

  // block and output buffers
  wire                drain_read_block;
  wire                drain_read_coded;
  wire [  ADDR_W-1:0] drain_addr;
  wire                drain_busy;
  wire [2*WORD_W-1:0] block_rdata;
  wire [2*WORD_W-1:0] coded_rdata;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buf
      wire block_fill_write = frame_to_fill && (frame_buf == b);
      wire block_enc_read = enc_src_rd && (enc_buf == b);
      wire block_drain_read = drain_read_block && (drain_buf == b);
      wire coded_enc_write = enc_dst_wr && (enc_coded == b);
      wire coded_drain_read = drain_read_coded && (drain_buf == b);

      en_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BUF_WORDS)
      ) u_block_ram (
          .clk  (clk),
          .en   (block_fill_write || block_enc_read || block_drain_read),
          .we   (block_fill_write),
          .addr (block_fill_write ? frame_word : (block_enc_read ? enc_src_addr : drain_addr)),
          .wdata(chunk_data),
          .rdata(block_rdata[WORD_W*b+:WORD_W])
      );

      en_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BUF_WORDS)
      ) u_out_ram (
          .clk  (clk),
          .en   (coded_enc_write || coded_drain_read),
          .we   (coded_enc_write),
          .addr (coded_enc_write ? enc_dst_addr : drain_addr),
          .wdata(enc_dst_data),
          .rdata(coded_rdata[WORD_W*b+:WORD_W])
      );
    end
  endgenerate

  always @(*) begin
    block_rdata_enc = block_rdata[WORD_W*enc_buf+:WORD_W];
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
      .rd_block     (drain_read_block),
      .rd_out       (drain_read_coded),
      .rd_buf       (drain_buf),
      .rd_addr      (drain_addr),
      .block_rdata  (block_rdata),
      .out_rdata    (coded_rdata),
      .out_full     (coded_full),
      .out_slen     ({coded_slen[1], coded_slen[0]}),
      .free_block   (drain_free_block),
      .free_out     (drain_free_coded),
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
      .busy         (drain_busy)
  );

  assign busy = {
    drain_busy,
    enc_busy,
    |(block_filled & ~block_result & block_busy),
    (frame_state == FRAME_CODE) || (frame_state == FRAME_PAD) || fill_valid
  };

endmodule

module en_stripe (
    input clk,
    input rst_n,

    // write plan
    input         wplan_valid,
    output        wplan_ready,
    input  [ 3:0] wplan_job,
    input  [ 4:0] wplan_k,
    input  [ 2:0] wplan_m,
    input  [ 2:0] wplan_l,
    input  [ 2:0] wplan_profile,
    input  [ 1:0] wplan_unit,
    input  [ 3:0] wplan_pool,
    input  [ 1:0] wplan_tier,
    input  [ 5:0] wplan_policy,
    input  [31:0] wplan_len,
    input  [63:0] wplan_ctime,
    input  [63:0] wplan_rec,
    input         wplan_mig,
    input         wplan_fmt,

    // buffer handles
    input         whdl_valid,
    output        whdl_ready,
    input  [63:0] whdl_handle,
    input         whdl_last,

    // object stream
    input          obj_valid,
    output         obj_ready,
    input  [255:0] obj_data,
    input  [  5:0] obj_bytes,
    input          obj_last,
    // verilator lint_off UNUSEDSIGNAL
    // objects arrive in plan order, and the checker compares the job
    input  [  3:0] obj_job,
    // verilator lint_on UNUSEDSIGNAL
    input  [ 31:0] obj_clen,

    // object stream of a migrate
    input          mobj_valid,
    output         mobj_ready,
    input  [255:0] mobj_data,
    input  [  5:0] mobj_bytes,
    input          mobj_last,
    // verilator lint_off UNUSEDSIGNAL
    // compared with the plan by the checker
    input  [  3:0] mobj_job,
    // verilator lint_on UNUSEDSIGNAL
    input  [ 31:0] mobj_clen,

    // data shards and record, write client 1
    output         wr1_cmd_valid,
    input          wr1_cmd_ready,
    output [ 63:0] wr1_cmd_addr,
    output [ 12:0] wr1_cmd_len,
    output [  3:0] wr1_cmd_job,
    output         wr1_cmd_tagged,
    output         wr1_dat_valid,
    input          wr1_dat_ready,
    output [255:0] wr1_dat_data,
    output         wr1_dat_last,
    input          wr1_done_valid,
    input          wr1_done_err,

    // parity shards, write client 2
    output         wr2_cmd_valid,
    input          wr2_cmd_ready,
    output [ 63:0] wr2_cmd_addr,
    output [ 12:0] wr2_cmd_len,
    output [  3:0] wr2_cmd_job,
    output         wr2_cmd_tagged,
    output         wr2_dat_valid,
    input          wr2_dat_ready,
    output [255:0] wr2_dat_data,
    output         wr2_dat_last,
    input          wr2_done_valid,
    input          wr2_done_err,

    // encoder
    output         enc_dat_valid,
    input          enc_dat_ready,
    output [255:0] enc_dat_data,
    output [  3:0] enc_dat_col,
    output [  8:0] enc_dat_word,
    output [  2:0] enc_dat_profile,
    output [  2:0] enc_dat_m,
    output         enc_dat_last,
    output [  9:0] enc_dat_words,
    input          enc_par_valid,
    output         enc_par_ready,
    input  [255:0] enc_par_data,
    input  [  1:0] enc_par_row,
    input          enc_par_last,
    output         enc_busy,

    // completion
    output        scpl_valid,
    input         scpl_ready,
    output [ 3:0] scpl_job,
    output [ 1:0] scpl_tier,
    output [ 2:0] scpl_profile,
    output [ 1:0] scpl_unit,
    output [ 3:0] scpl_pool,
    output [ 4:0] scpl_k,
    output [ 2:0] scpl_m,
    output [31:0] scpl_clen,

    // migrate release and result
    input         mgo_valid,
    output        mgo_ready,
    // verilator lint_off UNUSEDSIGNAL
    // compared with the plan by the checker
    input  [ 3:0] mgo_job,
    // verilator lint_on UNUSEDSIGNAL
    input         mgo_ok,
    output        mdone_valid,
    input         mdone_ready,
    output [ 3:0] mdone_job,
    output        mdone_ok,
    output [31:0] mdone_clen
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENC_W = 256 + 4 + 9 + 3 + 3 + 1 + 10;
  localparam integer REC_WORDS = EN_REC_BYTES / 32;
  localparam [12:0] REC_LEN = EN_REC_BYTES[12:0];
  localparam [3:0] REC_LAST = REC_WORDS[3:0] - 4'd1;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam integer PEND_W = 5;

  // object states
  localparam [2:0] ST_PLAN = 3'd0;
  localparam [2:0] ST_HDL = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_REC = 3'd4;
  localparam [2:0] ST_CPL = 3'd5;
  localparam [2:0] ST_DRAIN = 3'd6;
  localparam [2:0] ST_MDONE = 3'd7;

  integer i;
  genvar g;

  reg [2:0] state;

  // plan fields
  reg [3:0] plan_job;
  reg [4:0] plan_k;
  reg [2:0] plan_m;
  reg [2:0] plan_l;
  reg [2:0] plan_profile;
  reg [1:0] plan_unit;
  reg [3:0] plan_pool;
  reg [1:0] plan_tier;
  reg [5:0] plan_policy;
  reg [31:0] plan_len;
  reg [63:0] plan_ctime;
  reg [63:0] plan_rec;
  reg [31:0] plan_clen;
  reg plan_fmt;
  reg plan_mig;
  reg mgo_seen;
  reg mgo_pass;
  reg mdone_pass;
  reg [63:0] data_handle[0:EN_K_MAX-1];
  reg [63:0] par_handle[0:EN_M_MAX-1];
  reg [4:0] hdl_index;

  wire [1:0] hdl_par_index = hdl_index[1:0] - plan_k[1:0];
  wire [3:0] col_max = plan_k[3:0] - 4'd1;
  wire [1:0] row_max = plan_m[1:0] - 2'd1;
  wire [8:0] word_max = {plan_unit == EN_UNIT_16K, plan_unit != EN_UNIT_4K, 7'h7F};
  wire [31:0] unit_bytes = {
    17'd0, plan_unit == EN_UNIT_16K, plan_unit == EN_UNIT_8K, plan_unit == EN_UNIT_4K, 12'd0
  };
  wire has_parity = plan_m != 3'd0;

  assign wplan_ready = state == ST_PLAN;
  assign enc_busy    = has_parity && (state == ST_HDL || state == ST_RUN || state == ST_WAIT);
  assign whdl_ready  = state == ST_HDL;

  // byte packer, fed from obj or from mobj by the plan
  wire         obj_taken;
  reg          obj_closed;
  wire         src_valid = plan_mig ? mobj_valid : obj_valid;
  wire [255:0] src_data = plan_mig ? mobj_data : obj_data;
  wire [  5:0] src_bytes = plan_mig ? mobj_bytes : obj_bytes;
  wire         src_last = plan_mig ? mobj_last : obj_last;
  wire [ 31:0] src_clen = plan_mig ? mobj_clen : obj_clen;
  wire         src_ready;
  wire         pack_valid;
  wire         pack_ready;
  wire [255:0] pack_data;
  wire [  5:0] pack_bytes;
  wire         pack_last;
  wire         pack_in_ready;

  assign src_ready  = pack_in_ready && state == ST_RUN && !obj_closed;
  assign obj_ready  = src_ready && !plan_mig;
  assign mobj_ready = src_ready && plan_mig;
  assign obj_taken  = src_valid && src_ready;

  en_pack #(
      .IN_BYTES (32),
      .OUT_BYTES(32)
  ) u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (src_valid && state == ST_RUN && !obj_closed),
      .in_ready (pack_in_ready),
      .in_data  (src_data),
      .in_bytes (src_bytes),
      .in_last  (src_last),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_data),
      .out_bytes(pack_bytes),
      .out_last (pack_last)
  );

  // placement of each word
  reg [3:0] place_col;
  reg [8:0] place_word;
  reg [31:0] place_offset;
  reg place_pad;
  reg place_done;

  wire wr1_room;
  wire enc_in_ready;
  wire        place_go = state == ST_RUN && !place_done && wr1_room &&
      (enc_in_ready || !has_parity) && (place_pad || pack_valid);

  wire [31:0] pack_mask;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_mask
      assign pack_mask[g] = pack_bytes > g;
    end
  endgenerate

  wire [255:0] place_data;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_lane
      assign place_data[8*g+:8] = pack_data[8*g+:8] & {8{pack_mask[g] && !place_pad}};
    end
  endgenerate

  wire place_obj_end = place_pad || (pack_last && place_word[0]);
  wire place_unit_end = place_word == word_max || place_obj_end;
  wire place_stripe_end = place_obj_end || (place_word == word_max && place_col == col_max);
  wire place_chunk_end = place_unit_end || place_word[4:0] == 5'd31;
  wire [9:0] place_words = place_obj_end && place_col == 4'd0 ? {1'b0, place_word} + 10'd1 :
      {1'b0, word_max} + 10'd1;

  assign pack_ready = place_go && !place_pad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_col    <= 4'd0;
      place_word   <= 9'd0;
      place_offset <= 32'd0;
      place_pad    <= 1'b0;
      place_done   <= 1'b0;
      obj_closed   <= 1'b0;
    end else if (wplan_valid && wplan_ready) begin
      place_col    <= 4'd0;
      place_word   <= 9'd0;
      place_offset <= 32'd0;
      place_pad    <= 1'b0;
      place_done   <= 1'b0;
      obj_closed   <= 1'b0;
    end else begin
      if (obj_taken && src_last) begin
        obj_closed <= 1'b1;
      end
      if (place_go) begin
        place_pad <= !place_pad && pack_last && !place_word[0];
        if (place_obj_end) begin
          place_done <= 1'b1;
        end else if (place_word == word_max) begin
          place_word <= 9'd0;
          if (place_col == col_max) begin
            place_col    <= 4'd0;
            place_offset <= place_offset + unit_bytes;
          end else begin
            place_col <= place_col + 4'd1;
          end
        end else begin
          place_word <= place_word + 9'd1;
        end
      end
    end
  end

  // data shard crc
  reg  [31:0] data_crc          [0:EN_K_MAX-1];
  wire [31:0] data_crc_next;

  reg         data_crc_valid_s1;
  reg  [ 3:0] data_crc_col_s1;

  en_crc32c_32p u_data_crc (
      .clk    (clk),
      .data   (place_data),
      .bytes  (6'd32),
      .crc_in (data_crc[data_crc_col_s1]),
      .crc_out(data_crc_next)
  );

  // encoder feed
  wire [ENC_W-1:0] enc_out;
  // verilator lint_off UNUSEDSIGNAL
  // in_ready is used, the count only by the checker
  wire [      1:0] enc_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(ENC_W),
      .DEPTH(2)
  ) u_enc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(place_go && has_parity),
      .in_ready(enc_in_ready),
      .in_data({
        place_words, place_stripe_end, plan_m, plan_profile, place_word, place_col, place_data
      }),
      .out_valid(enc_dat_valid),
      .out_ready(enc_dat_ready),
      .out_data(enc_out),
      .count(enc_count)
  );

  assign enc_dat_data    = enc_out[255:0];
  assign enc_dat_col     = enc_out[259:256];
  assign enc_dat_word    = enc_out[268:260];
  assign enc_dat_profile = enc_out[271:269];
  assign enc_dat_m       = enc_out[274:272];
  assign enc_dat_last    = enc_out[275];
  assign enc_dat_words   = enc_out[285:276];

  // data shard writes and record
  reg  [  3:0] rec_index;
  reg  [255:0] rec_word;
  wire         wr1_cmd_idle;
  wire         wr1_mark_sent;
  wire         wr1_done_idle;
  wire         wr1_done_bad;
  wire         rec_go = state == ST_REC && wr1_room;
  wire         rec_end = rec_index == REC_LAST;

  en_stripe_wr u_wr1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .word_valid   (place_go || rec_go),
      .word_data    (rec_go ? rec_word : place_data),
      .word_last    (rec_go ? rec_end : place_chunk_end),
      .chunk_valid  (place_go ? place_chunk_end : rec_go && rec_end),
      .chunk_base   (rec_go ? plan_rec : data_handle[place_col]),
      .chunk_offset (rec_go ? 32'd0 : place_offset | {18'd0, place_word[8:5], 10'd0}),
      .chunk_len    (rec_go ? REC_LEN : {2'd0, {1'b0, place_word[4:0]} + 6'd1, 5'd0}),
      .chunk_mark   (rec_go),
      .job          (plan_job),
      .room         (wr1_room),
      .cmd_idle     (wr1_cmd_idle),
      .mark_sent    (wr1_mark_sent),
      .watch        (wplan_valid && wplan_ready),
      .done_idle    (wr1_done_idle),
      .done_err     (wr1_done_bad),
      .wr_cmd_valid (wr1_cmd_valid),
      .wr_cmd_ready (wr1_cmd_ready),
      .wr_cmd_addr  (wr1_cmd_addr),
      .wr_cmd_len   (wr1_cmd_len),
      .wr_cmd_job   (wr1_cmd_job),
      .wr_cmd_tagged(wr1_cmd_tagged),
      .wr_dat_valid (wr1_dat_valid),
      .wr_dat_ready (wr1_dat_ready),
      .wr_dat_data  (wr1_dat_data),
      .wr_dat_last  (wr1_dat_last),
      .wr_done_valid(wr1_done_valid),
      .wr_done_err  (wr1_done_err)
  );

  // parity shard writes
  reg  [ 8:0] par_word;
  reg  [31:0] par_offset;
  reg  [31:0] par_crc                                                 [0:EN_M_MAX-1];
  wire [31:0] par_crc_next;
  wire        wr2_room;
  wire        wr2_cmd_idle;
  wire        wr2_done_idle;
  wire        wr2_done_bad;
  // verilator lint_off UNUSEDSIGNAL
  // parity commands carry no record mark
  wire        wr2_mark_sent;
  // verilator lint_on UNUSEDSIGNAL
  wire        par_go = enc_par_valid && wr2_room;
  wire        par_chunk_end = enc_par_last || par_word[4:0] == 5'd31;
  wire        par_stripe_end = enc_par_last && enc_par_row == row_max;

  assign enc_par_ready = wr2_room;

  reg       par_crc_valid_s1;
  reg [1:0] par_crc_row_s1;

  en_crc32c_32p u_par_crc (
      .clk    (clk),
      .data   (enc_par_data),
      .bytes  (6'd32),
      .crc_in (par_crc[par_crc_row_s1]),
      .crc_out(par_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_word   <= 9'd0;
      par_offset <= 32'd0;
    end else if (wplan_valid && wplan_ready) begin
      par_word   <= 9'd0;
      par_offset <= 32'd0;
    end else if (par_go) begin
      if (enc_par_last) begin
        par_word <= 9'd0;
        if (par_stripe_end) begin
          par_offset <= par_offset + unit_bytes;
        end
      end else begin
        par_word <= par_word + 9'd1;
      end
    end
  end

  en_stripe_wr u_wr2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .word_valid   (par_go),
      .word_data    (enc_par_data),
      .word_last    (par_chunk_end),
      .chunk_valid  (par_go && par_chunk_end),
      .chunk_base   (par_handle[enc_par_row]),
      .chunk_offset (par_offset | {18'd0, par_word[8:5], 10'd0}),
      .chunk_len    ({2'd0, {1'b0, par_word[4:0]} + 6'd1, 5'd0}),
      .chunk_mark   (1'b0),
      .job          (plan_job),
      .room         (wr2_room),
      .cmd_idle     (wr2_cmd_idle),
      .mark_sent    (wr2_mark_sent),
      .watch        (wplan_valid && wplan_ready),
      .done_idle    (wr2_done_idle),
      .done_err     (wr2_done_bad),
      .wr_cmd_valid (wr2_cmd_valid),
      .wr_cmd_ready (wr2_cmd_ready),
      .wr_cmd_addr  (wr2_cmd_addr),
      .wr_cmd_len   (wr2_cmd_len),
      .wr_cmd_job   (wr2_cmd_job),
      .wr_cmd_tagged(wr2_cmd_tagged),
      .wr_dat_valid (wr2_dat_valid),
      .wr_dat_ready (wr2_dat_ready),
      .wr_dat_data  (wr2_dat_data),
      .wr_dat_last  (wr2_dat_last),
      .wr_done_valid(wr2_done_valid),
      .wr_done_err  (wr2_done_err)
  );

  // stripes sent to the encoder and not yet drained
  reg  [PEND_W-1:0] par_pending;
  wire              enc_stripe_in = place_go && has_parity && place_stripe_end;
  wire              enc_stripe_out = par_go && par_stripe_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_pending <= {PEND_W{1'b0}};
    end else if (enc_stripe_in != enc_stripe_out) begin
      par_pending <= enc_stripe_in ? par_pending + 1'b1 : par_pending - 1'b1;
    end
  end

  // crc state, one cycle behind the words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_crc_valid_s1 <= 1'b0;
      par_crc_valid_s1  <= 1'b0;
    end else begin
      data_crc_valid_s1 <= place_go;
      par_crc_valid_s1  <= par_go;
    end
  end

  always @(posedge clk) begin
    data_crc_col_s1 <= place_col;
    par_crc_row_s1  <= enc_par_row;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < EN_K_MAX; i = i + 1) begin
        data_crc[i] <= CRC_INIT;
      end
      for (i = 0; i < EN_M_MAX; i = i + 1) begin
        par_crc[i] <= CRC_INIT;
      end
    end else if (wplan_valid && wplan_ready) begin
      for (i = 0; i < EN_K_MAX; i = i + 1) begin
        data_crc[i] <= CRC_INIT;
      end
      for (i = 0; i < EN_M_MAX; i = i + 1) begin
        par_crc[i] <= CRC_INIT;
      end
    end else begin
      if (data_crc_valid_s1) begin
        data_crc[data_crc_col_s1] <= data_crc_next;
      end
      if (par_crc_valid_s1) begin
        par_crc[par_crc_row_s1] <= par_crc_next;
      end
    end
  end

  // record fields
  wire [63:0] rec_handle[0:EN_SHARDS-1];
  wire [31:0] rec_crc   [0:EN_SHARDS-1];

  generate
    for (g = 0; g < EN_SHARDS; g = g + 1) begin : g_slot
      wire [4:0] slot = g;
      wire [4:0] par_slot = slot - plan_k;
      wire is_data = slot < plan_k;
      wire is_par = !is_data && par_slot < {2'd0, plan_m};
      if (g < EN_K_MAX) begin : g_data
        assign rec_handle[g] = is_data ? data_handle[g] :
            is_par ? par_handle[par_slot[1:0]] : 64'd0;
        assign rec_crc[g] = is_data ? ~data_crc[g] : is_par ? ~par_crc[par_slot[1:0]] : 32'd0;
      end else begin : g_par
        assign rec_handle[g] = is_par ? par_handle[par_slot[1:0]] : 64'd0;
        assign rec_crc[g] = is_par ? ~par_crc[par_slot[1:0]] : 32'd0;
      end
    end
  endgenerate

  wire [2559:0] rec_image;

  assign rec_image[255:0] = {
    plan_ctime,
    32'd0,
    plan_clen,
    32'd0,
    plan_len,
    2'd0,
    plan_policy,
    6'd0,
    plan_unit,
    4'd0,
    plan_pool,
    6'd0,
    plan_tier,
    5'd0,
    plan_m,
    3'd0,
    plan_k,
    5'd0,
    plan_profile,
    EN_REC_VER_1
  };
  assign rec_image[EN_REC_HANDLE-1:EN_REC_FORMAT] = {
    {(EN_REC_HANDLE - EN_REC_L - 3) {1'b0}},
    plan_l,
    {(EN_REC_L - EN_REC_FORMAT - 1) {1'b0}},
    plan_fmt
  };
  assign rec_image[EN_REC_BYTES*8-1:EN_REC_CRC+EN_SHARDS*32] =
      {(EN_REC_BYTES * 8 - EN_REC_CRC - EN_SHARDS * 32) {1'b0}};

  generate
    for (g = 0; g < EN_SHARDS; g = g + 1) begin : g_image
      assign rec_image[EN_REC_HANDLE+64*g+:64] = rec_handle[g];
      assign rec_image[EN_REC_CRC+32*g+:32]    = rec_crc[g];
    end
  endgenerate

  always @(*) begin
    rec_word = 256'd0;
    for (i = 0; i < REC_WORDS; i = i + 1) begin
      if (rec_index == i[3:0]) begin
        rec_word = rec_image[256*i+:256];
      end
    end
  end

  // object sequence
  wire parity_idle = par_pending == {PEND_W{1'b0}} && wr2_cmd_idle && !par_crc_valid_s1;
  wire writes_done = wr1_done_idle && wr2_done_idle;
  wire writes_ok = !wr1_done_bad && !wr2_done_bad;
  reg  cpl_pending;

  // a migrate takes its go any time after its plan, before or after the object ends
  assign mgo_ready = plan_mig && !mgo_seen &&
      (state == ST_HDL || state == ST_RUN || state == ST_WAIT || state == ST_DRAIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgo_seen <= 1'b0;
      mgo_pass <= 1'b0;
    end else if (wplan_valid && wplan_ready) begin
      mgo_seen <= 1'b0;
      mgo_pass <= 1'b0;
    end else if (mgo_valid && mgo_ready) begin
      mgo_seen <= 1'b1;
      mgo_pass <= mgo_ok;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_PLAN;
      hdl_index   <= 5'd0;
      rec_index   <= 4'd0;
      cpl_pending <= 1'b0;
      mdone_pass  <= 1'b0;
    end else begin
      case (state)
        ST_PLAN: begin
          if (wplan_valid) begin
            state     <= ST_HDL;
            hdl_index <= 5'd0;
          end
        end
        ST_HDL: begin
          if (whdl_valid) begin
            hdl_index <= hdl_index + 5'd1;
            if (whdl_last) begin
              state <= ST_RUN;
            end
          end
        end
        ST_RUN: begin
          if (place_go && place_obj_end) begin
            state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (parity_idle && wr1_cmd_idle && !data_crc_valid_s1) begin
            state     <= plan_mig ? ST_DRAIN : ST_REC;
            rec_index <= 4'd0;
          end
        end

        // the record of a migrate waits for its go and for every shard write's response
        ST_DRAIN: begin
          if (mgo_seen && writes_done) begin
            if (mgo_pass && writes_ok) begin
              state <= ST_REC;
            end else begin
              mdone_pass <= 1'b0;
              state      <= ST_MDONE;
            end
          end
        end

        ST_MDONE: begin
          if (mdone_ready) begin
            state <= ST_PLAN;
          end
        end
        ST_REC: begin
          if (rec_go) begin
            rec_index <= rec_index + 4'd1;
            if (rec_end) begin
              state <= ST_CPL;
            end
          end
        end
        default: begin
          if (wr1_mark_sent) begin
            cpl_pending <= 1'b1;
          end
          if (scpl_valid && scpl_ready) begin
            cpl_pending <= 1'b0;
            state       <= ST_PLAN;
          end
          if (plan_mig && cpl_pending && wr1_done_idle) begin
            cpl_pending <= 1'b0;
            mdone_pass  <= !wr1_done_bad;
            state       <= ST_MDONE;
          end
        end
      endcase
    end
  end

  // plan and handle registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_job     <= 4'd0;
      plan_k       <= 5'd0;
      plan_m       <= 3'd0;
      plan_l       <= 3'd0;
      plan_profile <= 3'd0;
      plan_unit    <= 2'd0;
      plan_pool    <= 4'd0;
      plan_tier    <= 2'd0;
      plan_policy  <= 6'd0;
      plan_mig     <= 1'b0;
      plan_fmt     <= 1'b0;
    end else if (wplan_valid && wplan_ready) begin
      plan_mig     <= wplan_mig;
      plan_fmt     <= wplan_fmt;
      plan_job     <= wplan_job;
      plan_k       <= wplan_k;
      plan_m       <= wplan_m;
      plan_l       <= wplan_l;
      plan_profile <= wplan_profile;
      plan_unit    <= wplan_unit;
      plan_pool    <= wplan_pool;
      plan_tier    <= wplan_tier;
      plan_policy  <= wplan_policy;
    end
  end

  always @(posedge clk) begin
    if (wplan_valid && wplan_ready) begin
      plan_len   <= wplan_len;
      plan_ctime <= wplan_ctime;
      plan_rec   <= wplan_rec;
    end
    if (obj_taken && src_last) begin
      plan_clen <= src_clen;
    end
    if (whdl_valid && whdl_ready) begin
      if (hdl_index < plan_k) begin
        data_handle[hdl_index[3:0]] <= whdl_handle;
      end else begin
        par_handle[hdl_par_index] <= whdl_handle;
      end
    end
  end

  assign scpl_valid   = cpl_pending && !plan_mig;
  assign scpl_job     = plan_job;
  assign scpl_tier    = plan_tier;
  assign scpl_profile = plan_profile;
  assign scpl_unit    = plan_unit;
  assign scpl_pool    = plan_pool;
  assign scpl_k       = plan_k;
  assign scpl_m       = plan_m;
  assign scpl_clen    = plan_clen;

  assign mdone_valid  = state == ST_MDONE;
  assign mdone_job    = plan_job;
  assign mdone_ok     = mdone_pass;
  assign mdone_clen   = plan_clen;

endmodule

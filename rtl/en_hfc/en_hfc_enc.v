module en_hfc_enc #(
    parameter integer LANES = 16
) (
    input clk,
    input rst_n,

    // code table writes into the idle bank
    input             tab_valid,
    input             tab_cls,
    input      [ 7:0] tab_sym,
    input      [ 3:0] tab_len,
    input      [10:0] tab_code,
    output            tab_free,
    input             bank_load,

    // block to encode
    input          start_valid,
    output         start_ready,
    input          start_raw,
    input  [ 16:0] start_len,
    input  [ 16:0] start_lit,
    input  [ 16:0] start_seq,
    input  [ 16:0] start_plen,
    input  [191:0] start_slen,
    input  [ 31:0] start_hcrc,
    input  [ 31:0] start_crc,

    // block buffer reads
    output         src_rd,
    output [ 10:0] src_addr,
    input  [255:0] src_data,

    // output buffer writes
    output         dst_wr,
    output [ 10:0] dst_addr,
    output [255:0] dst_data,

    output reg done,
    output     busy
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer STREAMS = EN_ARC_STREAMS;
  localparam integer LIT_STREAMS = EN_ARC_LIT_STREAMS;
  localparam integer SEQ_STREAMS = EN_ARC_SEQ_STREAMS;
  localparam integer MAXLEN = EN_ARC_MAXLEN;
  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer RANK_W = $clog2(LANES);
  localparam integer STEPS = 32 / LANES;
  localparam integer STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam integer SLOTS = LANES / SEQ_STREAMS;
  localparam integer SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam integer FIELD_W = SLOTS * MAXLEN;
  localparam integer FLEN_W = $clog2(FIELD_W + 1);
  localparam integer LEN_W = EN_BHDR_SLEN_W;
  localparam integer ADDR_W = 11;
  localparam integer WORD_W = 256;
  localparam integer FILL_W = 8;
  localparam integer HEAD_BYTES = EN_HDR_BYTES + EN_ARC_DESC_BYTES;
  localparam integer HEAD_WORDS = (HEAD_BYTES + 31) / 32;
  localparam integer HEAD_W = 16 * WORD_W;
  localparam integer TAB_ENTRIES = 1024;
  localparam integer BANK_LENS = TAB_ENTRIES * 2;
  localparam integer NEAR_BITS = WORD_W - FIELD_W;
  localparam integer STEP_LAST_I = STEPS - 1;
  localparam [FILL_W-1:0] FILL_NEAR = NEAR_BITS[FILL_W-1:0];
  localparam [3:0] STEP_LAST = 4'd11;
  localparam [LEN_W-1:0] LANES_LEFT = LANES[LEN_W-1:0];
  localparam [STEP_W-1:0] STEP_END = STEP_LAST_I[STEP_W-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HEAD = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;

  integer i;
  integer l;
  integer j;
  integer span;

  // table banks
  reg  [ TAB_ENTRIES*4-1:0] tab_len_mem;
  reg  [TAB_ENTRIES*MAXLEN-1:0] tab_code_mem;
  reg  [          1:0] bank_loaded;
  reg                  bank_wr;
  reg                  bank_rd;

  assign tab_free = !bank_loaded[bank_wr];

  // codes are kept left-aligned in 11 bits so that the packers need no second shift
  wire [9:0] tab_index = {bank_wr, tab_cls, tab_sym};

  always @(posedge clk) begin
    for (i = 0; i < TAB_ENTRIES; i = i + 1) begin
      if (tab_valid && (tab_index == i[9:0])) begin
        tab_len_mem[4*i+:4]            <= tab_len;
        tab_code_mem[MAXLEN*i+:MAXLEN] <= tab_code << (4'd11 - tab_len);
      end
    end
  end

  // block parameters
  reg [          2:0] enc_state;
  reg                 enc_raw;
  reg [    LEN_W-1:0] enc_len;
  reg [    LEN_W-1:0] enc_lit;
  reg [    LEN_W-1:0] enc_seq;
  reg [    LEN_W-1:0] enc_plen;
  reg [        191:0] enc_slen;
  reg [         31:0] enc_hcrc;
  reg [         31:0] enc_crc;
  reg [          3:0] enc_step;
  reg [ ADDR_W-1:0] enc_region;
  reg                 pack_flush;

  wire enc_finish;

  assign start_ready = (enc_state == ST_IDLE) && bank_loaded[bank_rd];
  assign busy = (enc_state != ST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_loaded <= 2'b00;
      bank_wr     <= 1'b0;
      bank_rd     <= 1'b0;
    end else begin
      if (bank_load) begin
        bank_loaded[bank_wr] <= 1'b1;
        bank_wr              <= !bank_wr;
      end
      if (enc_finish) begin
        bank_loaded[bank_rd] <= 1'b0;
        bank_rd              <= !bank_rd;
      end
    end
  end

  always @(posedge clk) begin
    if (start_valid && start_ready) begin
      enc_raw  <= start_raw;
      enc_len  <= start_len;
      enc_lit  <= start_lit;
      enc_seq  <= start_seq;
      enc_plen <= start_plen;
      enc_slen <= start_slen;
      enc_hcrc <= start_hcrc;
      enc_crc  <= start_crc;
    end
  end

  // head region: header and descriptor
  reg [HEAD_W-1:0] head_vec;

  always @(*) begin
    head_vec = {HEAD_W{1'b0}};
    head_vec[63:0] = {enc_hcrc, 1'b0, 1'b1, {(EN_BHDR_ARC - LEN_W) {1'b0}}, enc_plen};
    head_vec[64+:8] = {7'd0, enc_raw};
    head_vec[72+:24] = {7'd0, enc_len};
    head_vec[96+:32] = enc_crc;
    head_vec[128+:24] = {7'd0, enc_lit};
    head_vec[152+:24] = {7'd0, enc_seq};
    head_vec[192+:192] = enc_slen;
    head_vec[384+:BANK_LENS] = bank_rd ? tab_len_mem[BANK_LENS+:BANK_LENS] :
                                         tab_len_mem[0+:BANK_LENS];
  end

  // streams start on word boundaries right after the head region
  wire [255:0] region_slens = {64'd0, enc_slen};
  wire [15:0] region_slen = region_slens[16*enc_step+:16];
  wire [ADDR_W-1:0] region_words = region_slen[15:5] + {10'd0, (region_slen[4:0] != 5'd0)};
  wire head_write = (enc_state == ST_HEAD) && (enc_step < HEAD_WORDS[3:0]);
  wire head_done = (enc_state == ST_HEAD) && (enc_step == STEP_LAST);

  // source read ahead
  reg  [LEN_W-1:0] src_words_left;
  reg  [ADDR_W-1:0] src_next;
  reg              src_rd_s1;
  reg  [      1:0] src_inflight;
  // verilator lint_off UNUSEDSIGNAL
  // reads are issued only with room in the fifo
  wire             rx_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire             rx_out_valid;
  wire             rx_out_ready;
  wire [WORD_W-1:0] rx_out_data;
  wire [      1:0] rx_count;

  assign src_rd   = (enc_state == ST_RUN) && (src_words_left != {LEN_W{1'b0}}) &&
                    ({1'b0, rx_count} + {1'b0, src_inflight} < 3'd2);
  assign src_addr = src_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_rd_s1    <= 1'b0;
      src_inflight <= 2'd0;
    end else begin
      src_rd_s1 <= src_rd;
      if (src_rd != src_rd_s1) begin
        src_inflight <= src_rd ? src_inflight + 2'd1 : src_inflight - 2'd1;
      end
    end
  end

  en_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(2)
  ) u_rx_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (src_rd_s1),
      .in_ready (rx_in_ready),
      .in_data  (src_data),
      .out_valid(rx_out_valid),
      .out_ready(rx_out_ready),
      .out_data (rx_out_data),
      .count    (rx_count)
  );

  // steps of LANES bytes into the classifier
  reg              cls_st_valid;
  wire             cls_st_ready;
  reg  [LEN_W-1:0] feed_left;
  reg  [STEP_W-1:0] feed_lane;
  wire             feed_ready;
  wire             cls_in_valid;
  wire             cls_in_ready;
  wire [LANES*8-1:0] cls_in_data;
  wire [CNT_W-1:0] cls_in_bytes;
  wire [CNT_W-1:0] feed_bytes = (feed_left >= LANES_LEFT) ? LANES[CNT_W-1:0] : feed_left[CNT_W-1:0];
  wire             feed_valid = rx_out_valid && (feed_left != {LEN_W{1'b0}}) && !cls_st_valid;
  wire             feed_take = feed_valid && feed_ready;
  wire             feed_end = (feed_lane == STEP_END) || (feed_left <= LANES_LEFT);

  assign rx_out_ready = feed_take && feed_end;

  // pipeline advance, held while a packer could overflow
  wire             adv;
  wire             cls_out_valid;
  wire [LANES*8-1:0] cls_out_data;
  wire [CNT_W-1:0] cls_out_bytes;
  wire [LANES-1:0] cls_out_seq;
  wire             cls_out_last;
  // verilator lint_off UNUSEDSIGNAL
  // the parse flag was already reported by the fill side
  wire             cls_out_parse;
  // verilator lint_on UNUSEDSIGNAL

  // the slice keeps the classifier's ready out of the feed counters
  en_pipe #(
      .WIDTH(LANES * 8 + CNT_W)
  ) u_feed_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_valid),
      .in_ready (feed_ready),
      .in_data  ({rx_out_data[8*LANES*feed_lane+:8*LANES], feed_bytes}),
      .out_valid(cls_in_valid),
      .out_ready(cls_in_ready),
      .out_data ({cls_in_data, cls_in_bytes})
  );

  en_hfc_class #(
      .LANES(LANES)
  ) u_class (
      .clk      (clk),
      .rst_n    (rst_n),
      .st_valid (cls_st_valid),
      .st_ready (cls_st_ready),
      .st_raw   (enc_raw),
      .st_len   (enc_len),
      .in_valid (cls_in_valid),
      .in_ready (cls_in_ready),
      .in_data  (cls_in_data),
      .in_bytes (cls_in_bytes),
      .out_valid(cls_out_valid),
      .out_ready(adv),
      .out_data (cls_out_data),
      .out_bytes(cls_out_bytes),
      .out_seq  (cls_out_seq),
      .out_last (cls_out_last),
      .out_parse(cls_out_parse)
  );

  // state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_state      <= ST_IDLE;
      enc_step       <= 4'd0;
      enc_region     <= {ADDR_W{1'b0}};
      src_words_left <= {LEN_W{1'b0}};
      src_next       <= {ADDR_W{1'b0}};
      feed_left      <= {LEN_W{1'b0}};
      feed_lane      <= {STEP_W{1'b0}};
      cls_st_valid   <= 1'b0;
      done           <= 1'b0;
    end else begin
      done <= enc_finish;
      case (enc_state)
        ST_IDLE: begin
          if (start_valid && start_ready) begin
            enc_state  <= ST_HEAD;
            enc_step   <= 4'd0;
            enc_region <= HEAD_WORDS[ADDR_W-1:0];
          end
        end
        ST_HEAD: begin
          enc_step   <= enc_step + 4'd1;
          enc_region <= enc_region + region_words;
          if (head_done) begin
            enc_state      <= ST_RUN;
            src_words_left <= {5'd0, enc_len[LEN_W-1:5]} + {{(LEN_W - 1) {1'b0}}, (enc_len[4:0] != 5'd0)};
            src_next       <= {ADDR_W{1'b0}};
            feed_left      <= enc_len;
            feed_lane      <= {STEP_W{1'b0}};
            cls_st_valid   <= 1'b1;
          end
        end
        ST_RUN: begin
          if (cls_st_valid && cls_st_ready) begin
            cls_st_valid <= 1'b0;
          end
          if (src_rd) begin
            src_words_left <= src_words_left - 1'b1;
            src_next       <= src_next + 1'b1;
          end
          if (feed_take) begin
            feed_left <= feed_left - {{(LEN_W - CNT_W) {1'b0}}, feed_bytes};
            feed_lane <= feed_end ? {STEP_W{1'b0}} : feed_lane + 1'b1;
          end
          if (pack_flush) begin
            enc_state <= ST_FLUSH;
          end
        end
        ST_FLUSH: begin
          if (enc_finish) begin
            enc_state <= ST_IDLE;
          end
        end
        default: enc_state <= ST_IDLE;
      endcase
    end
  end

  // stage 1: code lookup, stream and slot of each lane
  reg                      s1_valid;
  reg                      s1_last;
  reg  [        LANES-1:0] s1_put;
  reg  [ LANES*MAXLEN-1:0] s1_code;
  reg  [      LANES*4-1:0] s1_len;
  reg  [      LANES*4-1:0] s1_stream;
  reg  [ LANES*SLOT_W-1:0] s1_slot;
  reg  [              2:0] lit_ptr;
  reg  [              1:0] seq_ptr;

  reg  [        LANES-1:0] lane_lit;
  reg  [        LANES-1:0] lane_seq;
  reg  [      LANES*4-1:0] lane_stream;
  reg  [ LANES*SLOT_W-1:0] lane_slot;
  reg  [     LANES*10-1:0] lane_index;
  reg  [        CNT_W-1:0] step_lits;
  reg  [        CNT_W-1:0] step_seqs;
  reg  [       RANK_W-1:0] lane_rank;
  // verilator lint_off UNUSEDSIGNAL
  // only the slot bits of the shifted rank are kept
  reg  [SLOT_W+RANK_W-1:0] lane_rank_wide;
  // verilator lint_on UNUSEDSIGNAL

  // the rank of a symbol within its class in the step gives its stream and its slot there,
  // as a step holds LANES / 8 symbols of a literal stream and LANES / 4 of a sequence stream
  always @(*) begin
    step_lits = {CNT_W{1'b0}};
    step_seqs = {CNT_W{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      lane_lit[l] = (l < cls_out_bytes) && !cls_out_seq[l];
      lane_seq[l] = (l < cls_out_bytes) && cls_out_seq[l];
      lane_index[10*l+:10] = {bank_rd, cls_out_seq[l], cls_out_data[8*l+:8]};
      if (cls_out_seq[l]) begin
        lane_rank = step_seqs[RANK_W-1:0];
        lane_rank_wide = {{SLOT_W{1'b0}}, lane_rank} >> 2;
        lane_stream[4*l+:4] = LIT_STREAMS[3:0] + {2'd0, seq_ptr + lane_rank[1:0]};
        lane_slot[SLOT_W*l+:SLOT_W] = lane_rank_wide[SLOT_W-1:0];
      end else begin
        lane_rank = step_lits[RANK_W-1:0];
        lane_rank_wide = {{SLOT_W{1'b0}}, lane_rank} >> 3;
        lane_stream[4*l+:4] = {1'b0, lit_ptr + lane_rank[2:0]};
        lane_slot[SLOT_W*l+:SLOT_W] = lane_rank_wide[SLOT_W-1:0];
      end
      step_lits = step_lits + {{(CNT_W - 1) {1'b0}}, lane_lit[l]};
      step_seqs = step_seqs + {{(CNT_W - 1) {1'b0}}, lane_seq[l]};
    end
  end

  wire cls_take = cls_out_valid && adv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_last  <= 1'b0;
      lit_ptr  <= 3'd0;
      seq_ptr  <= 2'd0;
    end else begin
      if (enc_state == ST_HEAD) begin
        lit_ptr <= 3'd0;
        seq_ptr <= 2'd0;
      end else if (cls_take) begin
        lit_ptr <= lit_ptr + step_lits[2:0];
        seq_ptr <= seq_ptr + step_seqs[1:0];
      end
      if (adv) begin
        s1_valid <= cls_out_valid;
        s1_last  <= cls_out_valid && cls_out_last;
      end
    end
  end

  always @(posedge clk) begin
    if (cls_take) begin
      s1_put    <= lane_lit | lane_seq;
      s1_stream <= lane_stream;
      s1_slot   <= lane_slot;
      for (l = 0; l < LANES; l = l + 1) begin
        s1_code[MAXLEN*l+:MAXLEN] <= tab_code_mem[MAXLEN*lane_index[10*l+:10]+:MAXLEN];
        s1_len[4*l+:4]            <= tab_len_mem[4*lane_index[10*l+:10]+:4];
      end
    end
  end

  // stage 2: codes dealt to the slots of each stream
  reg                             s2_valid;
  reg                             s2_last;
  reg  [STREAMS*SLOTS*MAXLEN-1:0] s2_code;
  reg  [     STREAMS*SLOTS*4-1:0] s2_len;
  reg  [STREAMS*SLOTS*MAXLEN-1:0] deal_code;
  reg  [     STREAMS*SLOTS*4-1:0] deal_len;

  always @(*) begin
    deal_code = {(STREAMS * SLOTS * MAXLEN) {1'b0}};
    deal_len  = {(STREAMS * SLOTS * 4) {1'b0}};
    for (i = 0; i < STREAMS; i = i + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (s1_put[l] && (s1_stream[4*l+:4] == i[3:0]) &&
              (s1_slot[SLOT_W*l+:SLOT_W] == j[SLOT_W-1:0])) begin
            deal_code[MAXLEN*(SLOTS*i+j)+:MAXLEN] = deal_code[MAXLEN*(SLOTS*i+j)+:MAXLEN] |
                                                    s1_code[MAXLEN*l+:MAXLEN];
            deal_len[4*(SLOTS*i+j)+:4] = deal_len[4*(SLOTS*i+j)+:4] | s1_len[4*l+:4];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_last  <= 1'b0;
    end else if (adv) begin
      s2_valid <= s1_valid;
      s2_last  <= s1_valid && s1_last;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s2_code <= deal_code;
      s2_len  <= s1_valid ? deal_len : {(STREAMS * SLOTS * 4) {1'b0}};
    end
  end

  // stage 3: the slots of each stream joined pairwise into one left-aligned field
  reg                        s3_valid;
  reg                        s3_last;
  reg  [        STREAMS-1:0] s3_put;
  reg  [STREAMS*FIELD_W-1:0] s3_bits;
  reg  [ STREAMS*FLEN_W-1:0] s3_len;
  reg  [  SLOTS*FIELD_W-1:0] join_bits;
  reg  [   SLOTS*FLEN_W-1:0] join_len;
  reg  [STREAMS*FIELD_W-1:0] joined_bits;
  reg  [ STREAMS*FLEN_W-1:0] joined_len;
  reg  [        STREAMS-1:0] joined_put;

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        join_bits[FIELD_W*j+:FIELD_W] = {s2_code[MAXLEN*(SLOTS*i+j)+:MAXLEN],
                                         {(FIELD_W - MAXLEN) {1'b0}}};
        join_len[FLEN_W*j+:FLEN_W] = {{(FLEN_W - 4) {1'b0}}, s2_len[4*(SLOTS*i+j)+:4]};
      end
      for (span = 1; span < SLOTS; span = span * 2) begin
        for (j = 0; j + span < SLOTS; j = j + 2 * span) begin
          join_bits[FIELD_W*j+:FIELD_W] = join_bits[FIELD_W*j+:FIELD_W] |
                                          (join_bits[FIELD_W*(j+span)+:FIELD_W] >>
                                           join_len[FLEN_W*j+:FLEN_W]);
          join_len[FLEN_W*j+:FLEN_W] = join_len[FLEN_W*j+:FLEN_W] +
                                       join_len[FLEN_W*(j+span)+:FLEN_W];
        end
      end
      joined_bits[FIELD_W*i+:FIELD_W] = join_bits[FIELD_W-1:0];
      joined_len[FLEN_W*i+:FLEN_W]    = join_len[FLEN_W-1:0];
      joined_put[i]                   = (s2_len[4*SLOTS*i+:4] != 4'd0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_last  <= 1'b0;
      s3_put   <= {STREAMS{1'b0}};
    end else if (adv) begin
      s3_valid <= s2_valid;
      s3_last  <= s2_valid && s2_last;
      s3_put   <= s2_valid ? joined_put : {STREAMS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      s3_bits <= joined_bits;
      s3_len  <= joined_len;
    end
  end

  // stage 4: bit packers, one pending word each
  reg [STREAMS*WORD_W-1:0] pack_cur;
  reg [STREAMS*FILL_W-1:0] pack_fill;
  reg [STREAMS*WORD_W-1:0] pack_pend;
  reg [STREAMS-1:0] pack_pend_valid;
  reg [STREAMS*ADDR_W-1:0] pack_addr;
  reg [STREAMS-1:0] pack_near;
  reg [STREAMS-1:0] write_grant;
  reg [STREAMS-1:0] write_seen;

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      pack_near[i] = pack_fill[FILL_W*i+:FILL_W] >= FILL_NEAR;
    end
  end

  assign adv = !(|(s3_put & pack_pend_valid & pack_near));

  // lowest stream with a pending word writes first
  always @(*) begin
    write_grant = {STREAMS{1'b0}};
    write_seen  = {STREAMS{1'b0}};
    for (i = 0; i < STREAMS; i = i + 1) begin
      if (i == 0) begin
        write_grant[i] = pack_pend_valid[i];
        write_seen[i]  = pack_pend_valid[i];
      end else begin
        write_grant[i] = pack_pend_valid[i] && !write_seen[i-1];
        write_seen[i]  = pack_pend_valid[i] || write_seen[i-1];
      end
    end
  end

  reg [WORD_W-1:0] write_data;
  reg [ADDR_W-1:0] write_addr;

  always @(*) begin
    write_data = {WORD_W{1'b0}};
    write_addr = {ADDR_W{1'b0}};
    for (i = 0; i < STREAMS; i = i + 1) begin
      if (write_grant[i]) begin
        write_data = write_data | pack_pend[WORD_W*i+:WORD_W];
        write_addr = write_addr | pack_addr[ADDR_W*i+:ADDR_W];
      end
    end
  end

  // packers fill from bit 255 down, and byte lanes count up from bit 0
  reg [WORD_W-1:0] write_lanes;

  always @(*) begin
    for (i = 0; i < WORD_W / 8; i = i + 1) begin
      write_lanes[8*i+:8] = write_data[WORD_W-1-8*i-:8];
    end
  end

  assign dst_wr   = head_write || (|write_grant);
  assign dst_addr = head_write ? {7'd0, enc_step} : write_addr;
  assign dst_data = head_write ? head_vec[WORD_W*enc_step+:WORD_W] : write_lanes;

  wire pack_empty = (pack_fill == {(STREAMS * FILL_W) {1'b0}}) && !(|pack_pend_valid);
  assign enc_finish = (enc_state == ST_FLUSH) && pack_empty;

  reg [STREAMS*WORD_W-1:0] pack_hi;
  reg [STREAMS*WORD_W-1:0] pack_lo;
  reg [STREAMS*(FILL_W+1)-1:0] pack_sum;
  reg [2*WORD_W-1:0] pack_ext;

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      pack_ext = {pack_cur[WORD_W*i+:WORD_W], {WORD_W{1'b0}}} |
                 ({s3_bits[FIELD_W*i+:FIELD_W], {(2 * WORD_W - FIELD_W) {1'b0}}} >>
                  pack_fill[FILL_W*i+:FILL_W]);
      pack_hi[WORD_W*i+:WORD_W] = pack_ext[2*WORD_W-1:WORD_W];
      pack_lo[WORD_W*i+:WORD_W] = pack_ext[WORD_W-1:0];
      pack_sum[(FILL_W+1)*i+:FILL_W+1] = {1'b0, pack_fill[FILL_W*i+:FILL_W]} +
                                         {{(FILL_W + 1 - FLEN_W) {1'b0}}, s3_len[FLEN_W*i+:FLEN_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_fill       <= {(STREAMS * FILL_W) {1'b0}};
      pack_pend_valid <= {STREAMS{1'b0}};
      pack_flush      <= 1'b0;
    end else begin
      if (adv && s3_valid && s3_last) begin
        pack_flush <= 1'b1;
      end else if (enc_state != ST_RUN) begin
        pack_flush <= 1'b0;
      end
      for (i = 0; i < STREAMS; i = i + 1) begin
        if (write_grant[i]) begin
          pack_pend_valid[i] <= 1'b0;
        end
        if (enc_state == ST_FLUSH) begin
          if (!pack_pend_valid[i] && (pack_fill[FILL_W*i+:FILL_W] != {FILL_W{1'b0}})) begin
            pack_pend_valid[i]             <= 1'b1;
            pack_fill[FILL_W*i+:FILL_W] <= {FILL_W{1'b0}};
          end
        end else if (adv && s3_put[i]) begin
          pack_fill[FILL_W*i+:FILL_W] <= pack_sum[(FILL_W+1)*i+:FILL_W];
          if (pack_sum[(FILL_W+1)*i+FILL_W]) begin
            pack_pend_valid[i] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      if (enc_state == ST_HEAD) begin
        pack_cur[WORD_W*i+:WORD_W] <= {WORD_W{1'b0}};
        if (enc_step == i[3:0]) begin
          pack_addr[ADDR_W*i+:ADDR_W] <= enc_region;
        end
      end else if (enc_state == ST_FLUSH) begin
        if (!pack_pend_valid[i] && (pack_fill[FILL_W*i+:FILL_W] != {FILL_W{1'b0}})) begin
          pack_pend[WORD_W*i+:WORD_W] <= pack_cur[WORD_W*i+:WORD_W];
          pack_cur[WORD_W*i+:WORD_W]  <= {WORD_W{1'b0}};
        end
      end else if (adv && s3_put[i]) begin
        if (pack_sum[(FILL_W+1)*i+FILL_W]) begin
          pack_pend[WORD_W*i+:WORD_W] <= pack_hi[WORD_W*i+:WORD_W];
          pack_cur[WORD_W*i+:WORD_W]  <= pack_lo[WORD_W*i+:WORD_W];
        end else begin
          pack_cur[WORD_W*i+:WORD_W] <= pack_hi[WORD_W*i+:WORD_W];
        end
      end
      if (write_grant[i]) begin
        pack_addr[ADDR_W*i+:ADDR_W] <= pack_addr[ADDR_W*i+:ADDR_W] + 1'b1;
      end
    end
  end

endmodule

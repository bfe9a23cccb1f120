module en_get_ctl_pha (
    input wire clk,
    input wire rst_n,

    // jobs that use en_rs, in verify order
    input  wire        start_valid,
    output wire        start_ready,
    input  wire        start_slot,
    input  wire        start_redo,
    output reg         slot,

    // first stripe on the named erasures while the verify pass runs
    input  wire        early_valid,
    input  wire        early_slot,
    input  wire        early_abort,
    output reg         early,
    output wire [ 2:0] early_rows,
    input  wire [ 3:0] info_job,
    input  wire [ 4:0] info_k,
    input  wire [ 2:0] info_m,
    input  wire [ 1:0] info_unit,
    input  wire [ 2:0] info_profile,
    input  wire [31:0] info_clen,
    input  wire        info_check,
    input  wire [15:0] info_erase,
    input  wire [19:0] info_surv,
    output reg         rs_start,

    // bank rule of en_rs
    input wire dec_busy,
    input wire enc_borrow,

    // record lookups
    output reg  [ 4:0] hdl_shard,
    input  wire [63:0] hdl_addr,
    output reg         crc_slot,
    output reg  [ 4:0] crc_shard,
    input  wire [31:0] crc_value,

    // shard crcs of a check job
    output reg        mask_valid,
    output reg        mask_slot,
    output reg [19:0] mask_fail,

    // read client
    output wire         pha_cmd_valid,
    input  wire         pha_cmd_ready,
    output wire [ 63:0] pha_cmd_addr,
    output wire [ 23:0] pha_cmd_len,
    output wire [  3:0] pha_cmd_job,
    output wire         pha_cmd_tagged,
    output wire         pha_cmd_eop,
    input  wire         pha_dat_valid,
    input  wire [511:0] pha_dat_data,
    output reg          pha_credit,

    // columns to en_rs
    output wire         dec_cmd_valid,
    input  wire         dec_cmd_ready,
    output wire         dec_cmd_check,
    output wire [  2:0] dec_cmd_profile,
    output wire [ 15:0] dec_cmd_erase,
    output wire [ 19:0] dec_cmd_surv,
    output wire         dec_cmd_slot,
    output wire         dec_cmd_early,
    output wire         dec_dat_valid,
    input  wire         dec_dat_ready,
    output wire [255:0] dec_dat_data,
    output wire [  4:0] dec_dat_col,
    output wire [  8:0] dec_dat_word,
    output wire         dec_dat_last,
    output wire [  9:0] dec_dat_words
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REM_W = 33;
  localparam integer BEAT_DEPTH = 128;
  localparam integer COL_DEPTH = 8;
  localparam integer COL_W = 1 + 1 + 1 + 5 + 10 + 10 + 1 + 3 + 16 + 20 + 1 + 1;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam integer DAT_W = 256 + 5 + 9 + 1 + 10;

  // walker states
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_BANK = 3'd1;
  localparam [2:0] W_SEL = 3'd2;
  localparam [2:0] W_LEN = 3'd3;
  localparam [2:0] W_PUSH = 3'd4;
  localparam [2:0] W_NEXT = 3'd5;
  localparam [2:0] W_STRIPE = 3'd6;
  localparam [2:0] W_HOLD = 3'd7;

  reg [2:0] walk_state;
  reg [4:0] walk_col;
  reg [4:0] walk_taken;
  reg [REM_W-1:0] walk_stripe_rem;
  reg [REM_W-1:0] walk_rem;
  reg [19:0] walk_pages;
  reg [63:0] walk_addr;
  reg [9:0] walk_nread;
  reg [9:0] walk_words;
  reg [15:0] walk_erase;
  reg [19:0] walk_surv;
  reg [4:0] walk_surv_last;
  reg hold_abort;
  // the job's fields are taken in the first cycle of W_BANK only, because the verify result of an
  // early job rewrites its erasure and survivor sets while phase a may still wait for a bank
  reg walk_load;

  wire [14:0] unit_bytes = {
    info_unit == EN_UNIT_16K, info_unit == EN_UNIT_8K, info_unit == EN_UNIT_4K, 12'd0
  };
  wire [18:0] stripe_bytes = {info_k, 14'd0} >> (2'd2 - info_unit);
  wire [2:0] unit_pages = unit_bytes[14:12];
  wire [4:0] col_max = info_k + {2'd0, info_m} - 5'd1;
  wire walk_data = walk_col < info_k;
  wire [31:0] surv_all = {12'd0, walk_surv};
  wire [15:0] walk_erase_data = walk_erase & ~(16'hFFFF << info_k);
  reg [2:0] erase_count;
  wire walk_pick = info_check ? 1'b1 : surv_all[walk_col];
  wire walk_first = walk_taken == 5'd0;
  wire walk_final = walk_col == (info_check ? col_max : walk_surv_last);
  wire walk_job_end = info_check && walk_final && $signed(
      walk_stripe_rem
  ) <= $signed(
      {14'd0, stripe_bytes}
  );
  // verilator lint_off UNUSEDSIGNAL
  wire [     14:0] rem_len = (!walk_rem[REM_W-1] && walk_rem >= {18'd0, unit_bytes}) ?
                             unit_bytes : (walk_rem[14:0] + 15'd63) & 15'h7FC0;
  // verilator lint_on UNUSEDSIGNAL
  wire rem_empty = walk_rem[REM_W-1] || walk_rem == {REM_W{1'b0}};

  wire col_in_ready;
  wire need_read = walk_nread != 10'd0;
  wire push_go = walk_state == W_PUSH && col_in_ready && (!need_read || pha_cmd_ready);

  assign start_ready    = walk_state == W_IDLE || walk_state == W_HOLD && !hold_abort;
  assign early_rows     = erase_count;

  // rows of the early stripe, at most m
  integer e;

  always @(*) begin
    erase_count = 3'd0;
    for (e = 0; e < 16; e = e + 1) begin
      erase_count = erase_count + {2'd0, walk_erase_data[e]};
    end
  end

  // the survivor set need not hold k shards, so a stripe ends at its highest survivor
  reg [4:0] surv_last;

  always @(*) begin
    surv_last = 5'd0;
    for (e = 0; e < EN_SHARDS; e = e + 1) begin
      if (info_surv[e]) surv_last = e[4:0];
    end
  end
  assign pha_cmd_valid  = walk_state == W_PUSH && need_read && col_in_ready;
  assign pha_cmd_addr   = {walk_addr[63:12] + {32'd0, walk_pages}, walk_addr[11:0]};
  assign pha_cmd_len    = {9'd0, walk_nread, 5'd0};
  assign pha_cmd_job    = info_job;
  assign pha_cmd_tagged = 1'b1;
  assign pha_cmd_eop    = 1'b1;

  // stripe and column walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= W_IDLE;
      slot       <= 1'b0;
      rs_start   <= 1'b0;
      hdl_shard  <= 5'd0;
      early      <= 1'b0;
      hold_abort <= 1'b0;
      walk_load  <= 1'b0;
    end else begin
      rs_start  <= 1'b0;
      walk_load <= 1'b0;
      if (early && early_abort) hold_abort <= 1'b1;
      case (walk_state)
        W_IDLE: begin
          if (start_valid) begin
            slot       <= start_slot;
            rs_start   <= 1'b1;
            walk_load  <= 1'b1;
            walk_state <= W_BANK;
          end else if (early_valid) begin
            slot       <= early_slot;
            rs_start   <= 1'b1;
            early      <= 1'b1;
            walk_load  <= 1'b1;
            walk_state <= W_BANK;
          end
        end
        W_BANK: begin
          if (dec_busy && !enc_borrow) walk_state <= W_SEL;
        end
        W_SEL: begin
          hdl_shard  <= walk_col;
          walk_state <= W_LEN;
        end
        W_LEN: walk_state <= walk_pick ? W_PUSH : W_NEXT;
        W_PUSH: begin
          if (push_go) walk_state <= !walk_final ? W_SEL : early ? W_HOLD : W_STRIPE;
        end
        // the early stripe waits for the verify result. the job then goes on with its next
        // stripe, starts again on the final erasure set, or ends when it does not decode
        W_HOLD: begin
          if (hold_abort) begin
            early      <= 1'b0;
            hold_abort <= 1'b0;
            walk_state <= W_IDLE;
          end else if (start_valid) begin
            early      <= 1'b0;
            walk_load  <= start_redo;
            walk_state <= start_redo ? W_BANK : W_STRIPE;
          end
        end
        W_NEXT: walk_state <= W_SEL;
        W_STRIPE: walk_state <= rem_empty ? W_IDLE : W_SEL;
        default: walk_state <= W_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_erase      <= info_erase;
      walk_surv       <= info_surv;
      walk_surv_last  <= surv_last;
      walk_stripe_rem <= {1'b0, info_clen};
      walk_rem        <= {1'b0, info_clen};
      walk_pages      <= 20'd0;
      walk_col        <= 5'd0;
      walk_taken      <= 5'd0;
    end
    if (walk_state == W_LEN) begin
      walk_addr <= hdl_addr;
      if (walk_data) begin
        walk_nread <= rem_empty ? 10'd0 : rem_len[14:5];
        walk_rem   <= walk_rem - {18'd0, unit_bytes};
      end else begin
        walk_nread <= walk_words;
      end
      if (walk_col == 5'd0) walk_words <= rem_len[14:5];
    end
    if (push_go) begin
      walk_taken <= walk_taken + 5'd1;
    end
    if (walk_state == W_NEXT || push_go) begin
      walk_col <= walk_col + 5'd1;
    end
    if (push_go && walk_final) begin
      walk_stripe_rem <= walk_stripe_rem - {14'd0, stripe_bytes};
      walk_rem        <= walk_stripe_rem - {14'd0, stripe_bytes};
      walk_pages      <= walk_pages + {17'd0, unit_pages};
      walk_col        <= 5'd0;
      walk_taken      <= 5'd0;
    end
  end

  // column queue
  wire             col_valid;
  wire [COL_W-1:0] col_data;
  wire [      3:0] col_count_unused;
  wire             col_pop;

  en_fifo #(
      .WIDTH(COL_W),
      .DEPTH(COL_DEPTH)
  ) u_col (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_go),
      .in_ready(col_in_ready),
      .in_data({
        early,
        walk_first,
        walk_final,
        walk_col,
        walk_nread,
        walk_words,
        info_check,
        info_profile,
        walk_erase_data,
        walk_surv,
        walk_job_end,
        slot
      }),
      .out_valid(col_valid),
      .out_ready(col_pop),
      .out_data(col_data),
      .count(col_count_unused)
  );

  wire       col_early = col_data[COL_W-1];
  wire       col_first = col_data[COL_W-2];
  wire       col_last = col_data[COL_W-3];
  wire [4:0] col_shard = col_data[COL_W-4-:5];
  wire [9:0] col_nread = col_data[COL_W-9-:10];
  wire [9:0] col_words = col_data[COL_W-19-:10];

  wire       col_job_end = col_data[1];
  wire       col_slot = col_data[0];
  wire       col_check = col_data[41];

  assign dec_cmd_check   = col_data[41];
  assign dec_cmd_profile = col_data[40:38];
  assign dec_cmd_erase   = col_data[37:22];
  assign dec_cmd_surv    = col_data[21:2];
  assign dec_cmd_slot    = col_slot;
  assign dec_cmd_early   = col_early;

  // survivor beats
  wire         beat_valid;
  wire [511:0] beat_data;
  wire [  7:0] beat_count_unused;
  wire         beat_in_ready_unused;
  wire         beat_pop;

  en_fifo #(
      .WIDTH(512),
      .DEPTH(BEAT_DEPTH)
  ) u_beat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pha_dat_valid),
      .in_ready (beat_in_ready_unused),
      .in_data  (pha_dat_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (beat_count_unused)
  );

  // column words, zero past the unit
  reg emit_cmd_done;
  reg [9:0] emit_word;
  wire dat_in_ready;
  wire emit_read = emit_word < col_nread;
  wire emit_end = emit_word == col_words - 10'd1;
  wire crc_idle;
  wire       emit_go = col_valid && crc_idle && (!col_first || emit_cmd_done) &&
      (!emit_read || beat_valid);
  wire emit_fire = emit_go && dat_in_ready;

  assign dec_cmd_valid = col_valid && col_first && !emit_cmd_done;
  assign col_pop       = emit_fire && emit_end;
  assign beat_pop      = emit_fire && emit_read && emit_word[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_cmd_done <= 1'b0;
      emit_word     <= 10'd0;
      pha_credit    <= 1'b0;
    end else begin
      pha_credit <= beat_pop;
      if (dec_cmd_valid && dec_cmd_ready) emit_cmd_done <= 1'b1;
      else if (col_pop) emit_cmd_done <= 1'b0;
      if (emit_fire) emit_word <= emit_end ? 10'd0 : emit_word + 10'd1;
    end
  end

  wire [255:0] emit_data = !emit_read ? 256'd0 : emit_word[0] ? beat_data[511:256] :
                           beat_data[255:0];

  en_pipe #(
      .WIDTH(DAT_W)
  ) u_dat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_go),
      .in_ready (dat_in_ready),
      .in_data  ({emit_data, col_shard, emit_word[8:0], col_last && emit_end, col_words}),
      .out_valid(dec_dat_valid),
      .out_ready(dec_dat_ready),
      .out_data ({dec_dat_data, dec_dat_col, dec_dat_word, dec_dat_last, dec_dat_words})
  );

  // shard crcs of a check job, compared with the record once its last column has left
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_FLUSH = 2'd1;
  localparam [1:0] C_CMP = 2'd2;
  localparam [1:0] C_DONE = 2'd3;

  integer        i;
  reg     [ 1:0] crc_state;
  reg     [31:0] shard_crc                                      [0:31];
  reg            crc_word_s1;
  reg     [ 4:0] crc_col_s1;
  wire    [31:0] crc_out;
  wire           crc_word = emit_fire && emit_read && col_check;

  assign crc_idle = crc_state == C_IDLE;

  en_crc32c_32p u_crc (
      .clk    (clk),
      .data   (emit_data),
      .bytes  (6'd32),
      .crc_in (shard_crc[crc_col_s1]),
      .crc_out(crc_out)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state   <= C_IDLE;
      crc_word_s1 <= 1'b0;
      crc_col_s1  <= 5'd0;
      crc_slot    <= 1'b0;
      crc_shard   <= 5'd0;
      mask_valid  <= 1'b0;
      mask_slot   <= 1'b0;
      mask_fail   <= 20'd0;
      for (i = 0; i < 32; i = i + 1) shard_crc[i] <= CRC_INIT;
    end else begin
      crc_word_s1 <= crc_word;
      mask_valid  <= 1'b0;
      if (crc_word) crc_col_s1 <= col_shard;
      if (crc_word_s1) shard_crc[crc_col_s1] <= crc_out;
      case (crc_state)
        C_IDLE: begin
          if (col_pop && col_job_end) begin
            crc_slot  <= col_slot;
            crc_shard <= 5'd0;
            mask_fail <= 20'd0;
            crc_state <= C_FLUSH;
          end
        end
        C_FLUSH: begin
          if (!crc_word_s1) crc_state <= C_CMP;
        end
        C_CMP: begin
          // unused and empty shards read 0 in the record and keep the initial value here
          if (~shard_crc[crc_shard] != crc_value) mask_fail[crc_shard] <= 1'b1;
          shard_crc[crc_shard] <= CRC_INIT;
          crc_shard <= crc_shard + 5'd1;
          if (crc_shard == 5'd19) crc_state <= C_DONE;
        end
        default: begin
          mask_valid <= 1'b1;
          mask_slot  <= crc_slot;
          crc_state  <= C_IDLE;
        end
      endcase
    end
  end

endmodule

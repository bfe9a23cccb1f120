module en_get_ctl_phb (
    input wire clk,
    input wire rst_n,

    // verified jobs in order
    input  wire        start_valid,
    output wire        start_ready,
    input  wire        start_slot,
    output reg         slot,
    input  wire [ 3:0] info_job,
    input  wire [ 4:0] info_k,
    input  wire [ 2:0] info_m,
    input  wire [ 1:0] info_unit,
    input  wire [31:0] info_clen,
    input  wire [31:0] info_len,
    input  wire [63:0] info_sgl,
    input  wire [15:0] info_sglcnt,
    input  wire        info_check,
    input  wire        info_mig,
    input  wire [19:0] info_erase,
    input  wire        info_solve,
    input  wire        info_singular,
    input  wire [63:0] info_aux,
    input  wire [31:0] info_auxlen,

    // record lookups
    output reg  [ 4:0] hdl_shard,
    input  wire [63:0] hdl_addr,
    output wire [ 4:0] crc_shard,
    input  wire [31:0] crc_value,

    // read client
    output wire         phb_cmd_valid,
    input  wire         phb_cmd_ready,
    output wire [ 63:0] phb_cmd_addr,
    output wire [ 23:0] phb_cmd_len,
    output wire [  3:0] phb_cmd_job,
    output wire         phb_cmd_tagged,
    output wire         phb_cmd_eop,
    input  wire         phb_dat_valid,
    input  wire [511:0] phb_dat_data,
    output reg          phb_credit,

    // rebuilt rows and check results
    input  wire         dec_par_valid,
    output wire         dec_par_ready,
    input  wire [255:0] dec_par_data,
    input  wire         dec_chk_valid,
    output wire         dec_chk_ready,
    input  wire [  3:0] dec_chk_bad,

    // output part
    output wire         gjob_valid,
    input  wire         gjob_ready,
    output wire [  3:0] gjob_job,
    output wire [ 63:0] gjob_sgl,
    output wire [ 15:0] gjob_sglcnt,
    output wire [ 31:0] gjob_len,
    output wire         gstr_valid,
    input  wire         gstr_ready,
    output wire [255:0] gstr_data,
    output wire [  5:0] gstr_bytes,
    output wire         gstr_last,

    // re-striped object of a migrate
    output wire         mobj_valid,
    input  wire         mobj_ready,
    output wire [255:0] mobj_data,
    output wire [  5:0] mobj_bytes,
    output wire         mobj_last,
    output wire [  3:0] mobj_job,
    output wire [ 31:0] mobj_clen,

    // scrub report
    output wire         rpt_cmd_valid,
    input  wire         rpt_cmd_ready,
    output wire [ 63:0] rpt_cmd_addr,
    output wire [ 12:0] rpt_cmd_len,
    output wire [  3:0] rpt_cmd_job,
    output wire         rpt_cmd_tagged,
    output wire         rpt_dat_valid,
    input  wire         rpt_dat_ready,
    output wire [255:0] rpt_dat_data,
    output wire         rpt_dat_last,
    input  wire         rpt_done_valid,
    input  wire         rpt_done_err,

    // result
    output reg        done_valid,
    output reg        done_corrupt,
    output reg        done_err,
    output reg [31:0] done_count
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer REM_W = 33;
  localparam integer BEAT_DEPTH = 128;
  localparam integer UNIT_DEPTH = 8;
  localparam integer UNIT_W = 2 + 10 + 10 + 2 + 32;
  localparam integer STR_W = 256 + 6 + 1 + 1 + 4 + 32;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [12:0] RPT_LEN = EN_SCRE_BYTES[12:0];

  // unit kinds
  localparam [1:0] U_READ = 2'd0;
  localparam [1:0] U_REBUILT = 2'd1;
  localparam [1:0] U_CHECK = 2'd2;
  localparam [1:0] U_END = 2'd3;

  // walker states
  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_JOB = 3'd1;
  localparam [2:0] W_SEL = 3'd2;
  localparam [2:0] W_LEN = 3'd3;
  localparam [2:0] W_PUSH = 3'd4;
  localparam [2:0] W_STRIPE = 3'd5;
  localparam [2:0] W_END = 3'd6;
  localparam [2:0] W_WAIT = 3'd7;

  reg [2:0] walk_state;
  reg [4:0] walk_col;
  reg [1:0] walk_rank;
  reg [REM_W-1:0] walk_stripe_rem;
  reg [REM_W-1:0] walk_rem;
  reg [19:0] walk_pages;
  reg [31:0] walk_stripe;
  reg [63:0] walk_addr;
  reg [1:0] walk_kind;
  reg [9:0] walk_nread;
  reg [9:0] walk_words;
  reg walk_skip;

  wire [14:0] unit_bytes = {
    info_unit == EN_UNIT_16K, info_unit == EN_UNIT_8K, info_unit == EN_UNIT_4K, 12'd0
  };
  wire [18:0] stripe_bytes = {info_k, 14'd0} >> (2'd2 - info_unit);
  wire [2:0] unit_pages = unit_bytes[14:12];
  wire walk_col_last = walk_col == info_k - 5'd1;
  wire [31:0] erase_all = {12'd0, info_erase};
  wire walk_erased = erase_all[walk_col];
  // verilator lint_off UNUSEDSIGNAL
  wire [      14:0] rem_len = (!walk_rem[REM_W-1] && walk_rem >= {18'd0, unit_bytes}) ?
                              unit_bytes : (walk_rem[14:0] + 15'd63) & 15'h7FC0;
  // verilator lint_on UNUSEDSIGNAL
  wire rem_empty = walk_rem[REM_W-1] || walk_rem == {REM_W{1'b0}};
  wire stripe_empty = walk_stripe_rem[REM_W-1] || walk_stripe_rem == {REM_W{1'b0}};

  wire unit_in_ready;
  wire need_read = walk_kind == U_READ;
  wire walk_push = walk_state == W_PUSH && !walk_skip || walk_state == W_END;
  wire              push_go = walk_push && unit_in_ready && (!need_read || walk_skip ||
                              walk_state == W_END || phb_cmd_ready);
  wire emit_job_done;

  // a GET that rebuilds waits for the setup of its first stripe, and after a singular matrix it
  // sends no gjob and drops its words, so that the destination is neither read nor written
  wire walk_get = !info_check && !info_mig;
  wire walk_held = walk_get && !info_solve;
  wire walk_drop = walk_get && info_singular;

  assign start_ready    = walk_state == W_IDLE;
  assign gjob_valid     = walk_state == W_JOB && walk_get && info_solve && !info_singular;
  assign gjob_job       = info_job;
  assign gjob_sgl       = info_sgl;
  assign gjob_sglcnt    = info_sglcnt;
  assign gjob_len       = info_len;
  assign phb_cmd_valid  = walk_state == W_PUSH && !walk_skip && need_read && unit_in_ready;
  assign phb_cmd_addr   = {walk_addr[63:12] + {32'd0, walk_pages}, walk_addr[11:0]};
  assign phb_cmd_len    = {9'd0, walk_nread, 5'd0};
  assign phb_cmd_job    = info_job;
  assign phb_cmd_tagged = 1'b1;
  assign phb_cmd_eop    = 1'b1;

  // stripe and unit walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= W_IDLE;
      slot       <= 1'b0;
      hdl_shard  <= 5'd0;
    end else begin
      case (walk_state)
        W_IDLE: begin
          if (start_valid) begin
            slot       <= start_slot;
            walk_state <= W_JOB;
          end
        end
        W_JOB: begin
          if (info_check) begin
            walk_state <= info_m == 3'd0 ? W_END : W_PUSH;
          end else if (gjob_valid && gjob_ready || info_mig || walk_drop && !walk_held) begin
            walk_state <= W_SEL;
          end
        end
        W_SEL: begin
          hdl_shard  <= walk_col;
          walk_state <= W_LEN;
        end
        W_LEN:   walk_state <= W_PUSH;
        W_PUSH: begin
          if (push_go || walk_skip) begin
            if (info_check || walk_col_last) walk_state <= W_STRIPE;
            else walk_state <= W_SEL;
          end
        end
        W_STRIPE: begin
          if (stripe_empty) walk_state <= W_END;
          else walk_state <= info_check ? W_PUSH : W_SEL;
        end
        W_END: begin
          if (push_go) walk_state <= W_WAIT;
        end
        W_WAIT: begin
          if (emit_job_done) walk_state <= W_IDLE;
        end
        default: walk_state <= W_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_state == W_JOB) begin
      walk_stripe_rem <= {1'b0, info_clen};
      walk_rem        <= {1'b0, info_clen};
      walk_pages      <= 20'd0;
      walk_stripe     <= 32'd0;
      walk_col        <= 5'd0;
      walk_rank       <= 2'd0;
      walk_kind       <= U_CHECK;
      walk_skip       <= 1'b0;
    end
    if (walk_state == W_LEN) begin
      walk_addr  <= hdl_addr;
      walk_rem   <= walk_rem - {18'd0, unit_bytes};
      walk_nread <= rem_empty ? 10'd0 : rem_len[14:5];
      if (walk_col == 5'd0) walk_words <= rem_len[14:5];
      walk_kind <= walk_erased ? U_REBUILT : U_READ;
      walk_skip <= !walk_erased && rem_empty;
    end
    if (walk_state == W_PUSH && (push_go || walk_skip)) begin
      walk_col <= walk_col + 5'd1;
      if (walk_kind == U_REBUILT) walk_rank <= walk_rank + 2'd1;
    end
    if (walk_state == W_STRIPE) begin
      walk_col  <= 5'd0;
      walk_rank <= 2'd0;
      walk_skip <= 1'b0;
      walk_rem  <= walk_stripe_rem;
    end
    if (walk_state == W_PUSH && (push_go || walk_skip) && (info_check || walk_col_last)) begin
      walk_stripe_rem <= walk_stripe_rem - {14'd0, stripe_bytes};
      walk_pages      <= walk_pages + {17'd0, unit_pages};
      walk_stripe     <= walk_stripe + 32'd1;
    end
  end

  // unit queue
  wire              unit_valid;
  wire [UNIT_W-1:0] unit_data;
  wire [       3:0] unit_count_unused;
  wire              unit_pop;
  wire [       1:0] push_kind = walk_state == W_END ? U_END : walk_kind;
  wire [      31:0] push_tag = info_check ? walk_stripe : {27'd0, walk_col};

  en_fifo #(
      .WIDTH(UNIT_W),
      .DEPTH(UNIT_DEPTH)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_go),
      .in_ready (unit_in_ready),
      .in_data  ({push_kind, walk_nread, walk_words, walk_rank, push_tag}),
      .out_valid(unit_valid),
      .out_ready(unit_pop),
      .out_data (unit_data),
      .count    (unit_count_unused)
  );

  wire [  1:0] unit_kind = unit_data[UNIT_W-1-:2];
  wire [  9:0] unit_nread = unit_data[UNIT_W-3-:10];
  wire [  9:0] unit_words = unit_data[UNIT_W-13-:10];
  wire [  1:0] unit_rank = unit_data[UNIT_W-23-:2];
  wire [ 31:0] unit_tag = unit_data[31:0];

  // data unit beats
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
      .in_valid (phb_dat_valid),
      .in_ready (beat_in_ready_unused),
      .in_data  (phb_dat_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_data),
      .count    (beat_count_unused)
  );

  // emit states
  localparam [2:0] E_RUN = 3'd0;
  localparam [2:0] E_RPT = 3'd1;
  localparam [2:0] E_FLUSH = 3'd2;
  localparam [2:0] E_CRC = 3'd3;
  localparam [2:0] E_DONE = 3'd4;

  reg [2:0] emit_state;
  reg [9:0] emit_word;
  reg [31:0] emit_rem;
  reg [4:0] rank_shard[0:EN_M_MAX-1];
  reg [3:0] rank_used;
  reg [31:0] rank_crc[0:EN_M_MAX-1];
  reg [1:0] crc_rank;
  reg emit_corrupt;
  reg emit_drop;
  reg rpt_cmd_done;
  reg rpt_dat_done;
  reg [63:0] rpt_addr;
  reg [31:0] rpt_issued;
  reg [31:0] rpt_done_count;
  reg rpt_err;
  reg [31:0] chk_count;
  reg [3:0] chk_bad;
  reg [31:0] chk_stripe;

  wire str_in_ready;
  wire emit_unit = emit_state == E_RUN && unit_valid;
  wire emit_is_read = unit_kind == U_READ;
  wire emit_is_rebuilt = unit_kind == U_REBUILT;
  wire         emit_last_word = emit_is_read ? emit_word == unit_nread - 10'd1 :
                                emit_word == unit_words - 10'd1;
  wire emit_keep = emit_is_read || emit_word < unit_nread;
  wire emit_have = emit_is_read ? beat_valid : dec_par_valid;
  wire emit_data_unit = emit_unit && (emit_is_read && unit_nread != 10'd0 || emit_is_rebuilt);
  wire emit_fire = emit_data_unit && emit_have && str_in_ready;
  wire emit_empty_read = emit_unit && emit_is_read && unit_nread == 10'd0;
  wire chk_fire = emit_unit && unit_kind == U_CHECK && dec_chk_valid;
  wire emit_out = emit_fire && emit_keep && emit_rem != 32'd0;
  wire [255:0] emit_data = !emit_is_read ? dec_par_data : emit_word[0] ? beat_data[511:256] :
                           beat_data[255:0];
  wire emit_full = emit_rem[31:5] != 27'd0;
  wire [5:0] emit_bytes = emit_full ? 6'd32 : {1'b0, emit_rem[4:0]};
  wire emit_final = emit_rem <= 32'd32;
  wire rpt_room = chk_count < info_auxlen;

  assign beat_pop = emit_fire && emit_is_read && emit_word[0];
  assign dec_par_ready = emit_unit && emit_is_rebuilt && str_in_ready;
  assign dec_chk_ready = emit_unit && unit_kind == U_CHECK;
  assign unit_pop = emit_fire && emit_last_word || emit_empty_read ||
                    chk_fire || emit_unit && unit_kind == U_END;

  // rebuilt shard crcs
  reg         crc_valid_s1;
  reg  [ 1:0] crc_rank_s1;
  reg         crc_valid_s2;
  wire [31:0] crc_out;
  wire        crc_word = emit_fire && emit_is_rebuilt && emit_keep;

  en_crc32c_32p u_crc (
      .clk    (clk),
      .data   (dec_par_data),
      .bytes  (6'd32),
      .crc_in (rank_crc[crc_rank_s1]),
      .crc_out(crc_out)
  );

  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state     <= E_RUN;
      emit_word      <= 10'd0;
      crc_valid_s1   <= 1'b0;
      crc_valid_s2   <= 1'b0;
      rank_used      <= 4'd0;
      emit_corrupt   <= 1'b0;
      rpt_cmd_done   <= 1'b0;
      rpt_dat_done   <= 1'b0;
      rpt_issued     <= 32'd0;
      rpt_done_count <= 32'd0;
      rpt_err        <= 1'b0;
      chk_count      <= 32'd0;
      phb_credit     <= 1'b0;
      done_valid     <= 1'b0;
      emit_drop      <= 1'b0;
    end else begin
      if (walk_state == W_JOB) emit_drop <= walk_drop;
      phb_credit   <= beat_pop;
      crc_valid_s1 <= crc_word;
      crc_valid_s2 <= crc_valid_s1;
      done_valid   <= 1'b0;
      if (emit_fire) emit_word <= emit_last_word ? 10'd0 : emit_word + 10'd1;
      if (emit_fire && emit_is_rebuilt && emit_word == 10'd0) begin
        rank_used[unit_rank] <= 1'b1;
      end
      if (rpt_done_valid) begin
        rpt_done_count <= rpt_done_count + 32'd1;
        if (rpt_done_err) rpt_err <= 1'b1;
      end
      case (emit_state)
        E_RUN: begin
          if (chk_fire && dec_chk_bad != 4'd0) begin
            chk_count <= chk_count + 32'd1;
            if (rpt_room) emit_state <= E_RPT;
          end
          if (emit_unit && unit_kind == U_END) emit_state <= E_FLUSH;
        end
        E_RPT: begin
          if (rpt_cmd_valid && rpt_cmd_ready) rpt_cmd_done <= 1'b1;
          if (rpt_dat_valid && rpt_dat_ready) rpt_dat_done <= 1'b1;
          if ((rpt_cmd_done || rpt_cmd_ready) && (rpt_dat_done || rpt_dat_ready)) begin
            rpt_cmd_done <= 1'b0;
            rpt_dat_done <= 1'b0;
            rpt_issued   <= rpt_issued + 32'd1;
            emit_state   <= E_RUN;
          end
        end
        E_FLUSH: begin
          if (!crc_valid_s1 && !crc_valid_s2) emit_state <= E_CRC;
        end
        E_CRC: begin
          if (rank_used[crc_rank] && ~rank_crc[crc_rank] != crc_value) emit_corrupt <= 1'b1;
          if (crc_rank == 2'd3) emit_state <= E_DONE;
        end
        E_DONE: begin
          if (rpt_done_count == rpt_issued) begin
            done_valid <= 1'b1;
            emit_state <= E_RUN;
          end
        end
        default: emit_state <= E_RUN;
      endcase
      if (done_valid) begin
        rank_used      <= 4'd0;
        emit_corrupt   <= 1'b0;
        rpt_issued     <= 32'd0;
        rpt_done_count <= 32'd0;
        rpt_err        <= 1'b0;
        chk_count      <= 32'd0;
      end
    end
  end

  assign emit_job_done = done_valid;

  always @(posedge clk) begin
    if (walk_state == W_JOB) begin
      emit_rem <= info_clen;
      rpt_addr <= info_aux;
      crc_rank <= 2'd0;
      for (r = 0; r < EN_M_MAX; r = r + 1) rank_crc[r] <= CRC_INIT;
    end
    if (emit_out) begin
      emit_rem <= emit_final ? 32'd0 : emit_rem - 32'd32;
    end
    if (emit_fire && emit_is_rebuilt && emit_word == 10'd0) begin
      rank_shard[unit_rank] <= unit_tag[4:0];
    end
    crc_rank_s1 <= unit_rank;
    if (crc_valid_s1) rank_crc[crc_rank_s1] <= crc_out;
    if (emit_state == E_CRC) crc_rank <= crc_rank + 2'd1;
    if (chk_fire) begin
      chk_bad    <= dec_chk_bad;
      chk_stripe <= unit_tag;
    end
    if (emit_state == E_RPT && (rpt_cmd_done || rpt_cmd_ready) &&
        (rpt_dat_done || rpt_dat_ready)) begin
      rpt_addr <= rpt_addr + 64'd16;
    end
  end

  assign crc_shard = rank_shard[crc_rank];

  always @(posedge clk) begin
    if (emit_state == E_DONE && rpt_done_count == rpt_issued) begin
      done_corrupt <= emit_corrupt;
      done_err     <= rpt_err;
      done_count   <= chk_count;
    end
  end

  // compressed stream to the output part, or to en_stripe for a migrate
  wire        str_valid;
  wire        str_mig;
  wire [ 3:0] str_job;
  wire [31:0] str_clen;

  en_pipe #(
      .WIDTH(STR_W)
  ) u_str (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_out && !emit_drop),
      .in_ready (str_in_ready),
      .in_data  ({emit_data, emit_bytes, emit_final, info_mig, info_job, info_clen}),
      .out_valid(str_valid),
      .out_ready(str_mig ? mobj_ready : gstr_ready),
      .out_data ({gstr_data, gstr_bytes, gstr_last, str_mig, str_job, str_clen})
  );

  assign gstr_valid = str_valid && !str_mig;
  assign mobj_valid = str_valid && str_mig;
  assign mobj_data  = gstr_data;
  assign mobj_bytes = gstr_bytes;
  assign mobj_last  = gstr_last;
  assign mobj_job   = str_job;
  assign mobj_clen  = str_clen;

  // report entries
  assign rpt_cmd_valid  = emit_state == E_RPT && !rpt_cmd_done;
  assign rpt_cmd_addr   = rpt_addr;
  assign rpt_cmd_len    = RPT_LEN;
  assign rpt_cmd_job    = info_job;
  assign rpt_cmd_tagged = 1'b1;
  assign rpt_dat_valid  = emit_state == E_RPT && !rpt_dat_done;
  assign rpt_dat_data   = {192'd0, 28'd0, chk_bad, chk_stripe};
  assign rpt_dat_last   = 1'b1;

endmodule

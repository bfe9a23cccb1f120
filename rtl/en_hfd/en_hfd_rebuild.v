module en_hfd_rebuild (
    input clk,
    input rst_n,

    // block to rebuild
    input        start,
    input        start_raw,
    input [ 3:0] start_kind,
    input [16:0] start_n,
    input [31:0] start_crc,
    input [16:0] start_lit,
    input [16:0] start_seq,

    // symbols
    input      [ 7:0] lit_valid,
    output reg [ 7:0] lit_ready,
    input      [63:0] lit_sym,
    input      [ 3:0] seq_valid,
    output reg [ 3:0] seq_ready,
    input      [31:0] seq_sym,

    // decoder result
    input            dec_valid,
    input      [3:0] dec_rej,
    output reg       flush,

    // source form, up to 12 bytes a word
    output        src_valid,
    input         src_ready,
    output [95:0] src_data,
    output [ 3:0] src_bytes,
    output        src_last,
    output [ 3:0] src_rej,
    output        busy
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [3:0] PH_IDLE = 4'd0;
  localparam [3:0] PH_TOKEN = 4'd1;
  localparam [3:0] PH_LEXT = 4'd2;
  localparam [3:0] PH_LIT = 4'd4;
  localparam [3:0] PH_MEXT = 4'd5;
  localparam [3:0] PH_RAW = 4'd6;
  localparam [3:0] PH_ZERO = 4'd7;
  localparam [3:0] PH_END = 4'd8;

  localparam [16:0] ZERO_BYTES = 17'd12;

  reg [3:0] rb_phase;
  reg [16:0] rb_run;
  reg [16:0] rb_rem;
  reg [16:0] rb_gap;
  reg rb_match15;
  reg [16:0] rb_lit_left;
  reg [16:0] rb_seq_left;
  reg [2:0] rb_lit_rot;
  reg [1:0] rb_seq_rot;
  reg rb_fail;
  reg [3:0] rb_fail_kind;
  reg rb_dec_done;
  reg [3:0] rb_dec_rej;
  reg [31:0] rb_crc_want;
  reg [31:0] rb_crc;

  // decision register
  reg rb_d_valid;
  reg [63:0] rb_d_lits;
  reg [31:0] rb_d_seq;
  reg [3:0] rb_d_ra;
  reg [2:0] rb_d_ns;
  reg [3:0] rb_d_rb;
  reg rb_d_zero;
  reg [3:0] rb_d_zbytes;
  reg rb_d_final;

  // source word register
  reg rb_c_valid;
  reg [95:0] rb_c_data;
  reg [3:0] rb_c_bytes;
  reg rb_c_final;
  reg rb_c_crced;

  wire c_release = rb_c_valid && (!rb_c_final || (rb_c_crced && rb_dec_done));
  wire c_go = c_release && src_ready;
  wire c_free = !rb_c_valid || c_go;
  wire d_go = rb_d_valid && c_free;
  wire s1_en = !rb_d_valid || d_go;

  // literal window in stream order
  reg [63:0] lw_sym;
  reg [7:0] lw_valid;
  reg [7:0] lw_therm;
  reg [31:0] qw_sym;
  reg [3:0] qw_valid;
  reg [3:0] qw_therm;
  reg [2:0] lit_index;
  reg [1:0] seq_index;
  integer j;

  always @(*) begin
    lit_index = 3'd0;
    seq_index = 2'd0;
    for (j = 0; j < 8; j = j + 1) begin
      lit_index = rb_lit_rot + j[2:0];
      lw_sym[8*j+:8] = lit_sym[{lit_index, 3'b000}+:8];
      lw_valid[j] = lit_valid[lit_index];
    end
    for (j = 0; j < 4; j = j + 1) begin
      seq_index = rb_seq_rot + j[1:0];
      qw_sym[8*j+:8] = seq_sym[{seq_index, 3'b000}+:8];
      qw_valid[j] = seq_valid[seq_index];
    end
    lw_therm[0] = lw_valid[0] && (rb_lit_left != 0);
    for (j = 1; j < 8; j = j + 1) begin
      lw_therm[j] = lw_therm[j-1] && lw_valid[j] && (rb_lit_left > j[16:0]);
    end
    qw_therm[0] = qw_valid[0] && (rb_seq_left != 0);
    for (j = 1; j < 4; j = j + 1) begin
      qw_therm[j] = qw_therm[j-1] && qw_valid[j] && (rb_seq_left > j[16:0]);
    end
  end

  reg [3:0] lit_avail;
  always @(*) begin
    lit_avail = 4'd0;
    for (j = 0; j < 8; j = j + 1) begin
      lit_avail = lit_avail + {3'd0, lw_therm[j]};
    end
  end

  // parse step
  wire run_small = (rb_run[16:4] == 0) && (rb_run[3:0] <= 4'd8);
  wire run_fits = run_small && (rb_run[3:0] <= lit_avail);
  wire [16:0] rem_avail_cap = (rb_rem[16:4] == 0 && rb_rem[3:0] < lit_avail) ? rb_rem : {13'd0, lit_avail};
  wire [16:0] zero_take = (rb_rem > ZERO_BYTES) ? ZERO_BYTES : rb_rem;
  wire [7:0] q2 = qw_sym[23:16];

  // length extension bytes at the head of the sequence bytes, up to the first below 255
  reg [2:0] chain_ff;
  reg chain_end;
  reg [7:0] chain_last;
  always @(*) begin
    chain_ff   = 3'd0;
    chain_end  = 1'b0;
    chain_last = 8'd0;
    for (j = 0; j < 4; j = j + 1) begin
      if (!chain_end && chain_ff == j[2:0] && qw_therm[j] && rb_rem > j[16:0]) begin
        if (qw_sym[8*j+:8] == 8'hFF) begin
          chain_ff = chain_ff + 3'd1;
        end else begin
          chain_end  = 1'b1;
          chain_last = qw_sym[8*j+:8];
        end
      end
    end
  end

  reg [9:0] chain_ff_sum;
  always @(*) begin
    case (chain_ff)
      3'd0: chain_ff_sum = 10'd0;
      3'd1: chain_ff_sum = 10'd255;
      3'd2: chain_ff_sum = 10'd510;
      3'd3: chain_ff_sum = 10'd765;
      default: chain_ff_sum = 10'd1020;
    endcase
  end

  wire [2:0] chain_used = chain_ff + {2'd0, chain_end};
  wire [9:0] chain_sum = chain_ff_sum + {2'd0, chain_last};
  wire [16:0] chain_need = {7'd0, chain_sum} + {14'd0, chain_used};
  wire chain_fits = rb_gap >= chain_need;

  // token position in this step's sequence bytes, and the bytes left before them
  reg [1:0] tok_pos;
  reg [16:0] tok_base;
  reg [3:0] tok_pre_lits;
  always @(*) begin
    tok_pos = 2'd0;
    tok_base = rb_rem;
    tok_pre_lits = 4'd0;
    case (rb_phase)
      PH_MEXT: tok_pos = chain_ff[1:0] + 2'd1;
      PH_LIT: begin
        tok_pos = rb_match15 ? 2'd3 : 2'd2;
        tok_base = rb_gap;
        tok_pre_lits = rb_run[3:0];
      end
      default: begin
      end
    endcase
  end

  wire [7:0] tok = qw_sym[{tok_pos, 3'b000}+:8];
  wire [3:0] tok_lit = tok[7:4];
  wire tok_here = qw_therm[tok_pos];
  wire [16:0] tok_after = tok_base - {15'd0, tok_pos} - 17'd1;
  wire tok_in_range = tok_base > {15'd0, tok_pos};
  wire tok_run_fits = tok_after >= {13'd0, tok_lit};
  wire [3:0] tok_room = lit_avail - tok_pre_lits;
  wire [3:0] tok_take = (tok_room < tok_lit) ? tok_room : tok_lit;

  // literal length byte right behind a token of 15
  wire [2:0] ext_pos = {1'b0, tok_pos} + 3'd1;
  wire [7:0] ext = qw_sym[{ext_pos[1:0], 3'b000}+:8];
  wire ext_here = !ext_pos[2] && qw_therm[ext_pos[1:0]] && (ext != 8'hFF);
  wire [9:0] ext_used = {2'd0, ext} + {7'd0, ext_pos} + 10'd16;
  wire [16:0] ext_gap = tok_base - {7'd0, ext_used};
  wire ext_fits = tok_base >= {7'd0, ext_used};
  wire [16:0] ext_run = {9'd0, ext} + 17'd15;

  reg [3:0] n_ra;
  reg [2:0] n_ns;
  reg [3:0] n_rb;
  reg n_zero;
  reg [3:0] n_zbytes;
  reg [3:0] n_phase;
  reg [16:0] n_run;
  reg [16:0] n_rem;
  reg [16:0] n_gap;
  reg n_match15;
  reg n_fail;
  reg n_ends;
  reg n_stall;
  reg tok_step;

  always @(*) begin
    n_ra = 4'd0;
    n_ns = 3'd0;
    n_rb = 4'd0;
    n_zero = 1'b0;
    n_zbytes = 4'd0;
    n_phase = rb_phase;
    n_run = rb_run;
    n_rem = rb_rem;
    n_gap = rb_gap;
    n_match15 = rb_match15;
    n_fail = 1'b0;
    n_ends = 1'b0;
    n_stall = 1'b0;
    tok_step = 1'b0;
    case (rb_phase)
      PH_TOKEN: begin
        if (rb_seq_left == 0) begin
          n_fail = 1'b1;
        end else if (qw_therm[0]) begin
          tok_step = 1'b1;
        end else begin
          n_stall = 1'b1;
        end
      end
      PH_LEXT: begin
        if (rb_seq_left == 0) begin
          n_fail = 1'b1;
        end else if (chain_used == 0) begin
          n_stall = 1'b1;
        end else if (!chain_fits) begin
          n_fail = 1'b1;
        end else begin
          n_ns  = chain_used;
          n_rem = rb_rem - {14'd0, chain_used};
          n_run = rb_run + {7'd0, chain_sum};
          n_gap = rb_gap - chain_need;
          if (chain_end) begin
            n_rb = lit_avail;
            n_rem = rb_rem - {14'd0, chain_used} - {13'd0, lit_avail};
            n_run = rb_run + {7'd0, chain_sum} - {13'd0, lit_avail};
            n_phase = PH_LIT;
          end
        end
      end
      PH_MEXT: begin
        if (rb_seq_left == 0) begin
          n_fail = 1'b1;
        end else if (chain_used == 0) begin
          n_stall = 1'b1;
        end else if (chain_end && chain_ff < 3'd3 && tok_here) begin
          tok_step = 1'b1;
        end else begin
          n_ns = chain_used;
          n_rem = rb_rem - {14'd0, chain_used};
          n_phase = chain_end ? PH_TOKEN : PH_MEXT;
        end
      end
      PH_LIT: begin
        if (rb_run > rb_lit_left) begin
          n_fail = 1'b1;
        end else if (!run_fits) begin
          n_ra = lit_avail;
          n_run = rb_run - {13'd0, lit_avail};
          n_rem = rb_rem - {13'd0, lit_avail};
          n_stall = (lit_avail == 0);
        end else begin
          n_ra  = rb_run[3:0];
          n_run = 17'd0;
          n_rem = rb_gap;
          if (rb_gap == 0) begin
            n_ends = 1'b1;
          end else if (rb_gap < 17'd3 || rb_seq_left < 17'd2) begin
            n_fail = 1'b1;
          end else if (!qw_therm[1]) begin
            n_stall = (rb_run == 0);
          end else if (!rb_match15) begin
            if (tok_here) begin
              tok_step = 1'b1;
            end else begin
              n_ns = 3'd2;
              n_rem = rb_gap - 17'd2;
              n_phase = PH_TOKEN;
            end
          end else if (!qw_therm[2]) begin
            n_ns = 3'd2;
            n_rem = rb_gap - 17'd2;
            n_phase = PH_MEXT;
          end else if (q2 != 8'hFF && tok_here) begin
            tok_step = 1'b1;
          end else begin
            n_ns = 3'd3;
            n_rem = rb_gap - 17'd3;
            n_phase = (q2 == 8'hFF) ? PH_MEXT : PH_TOKEN;
          end
        end
      end
      PH_RAW: begin
        n_ra = rem_avail_cap[3:0];
        n_rem = rb_rem - rem_avail_cap;
        n_ends = (rb_rem == rem_avail_cap);
        n_stall = (lit_avail == 0);
      end
      PH_ZERO: begin
        n_zero = 1'b1;
        n_zbytes = zero_take[3:0];
        n_rem = rb_rem - zero_take;
      end
      default: begin
      end
    endcase

    // token, then as many of its literals as are at hand
    if (tok_step) begin
      n_ns = {1'b0, tok_pos} + 3'd1;
      n_match15 = (tok[3:0] == 4'hF);
      n_rem = tok_after;
      if (!tok_in_range) begin
        n_fail = 1'b1;
      end else if (tok_lit == 4'hF && ext_here) begin
        n_ns = ext_pos + 3'd1;
        n_fail = !ext_fits;
        n_rb = tok_room;
        n_run = ext_run - {13'd0, tok_room};
        n_rem = tok_after - 17'd1 - {13'd0, tok_room};
        n_gap = ext_gap;
        n_phase = PH_LIT;
      end else if (tok_lit == 4'hF) begin
        n_run   = 17'd15;
        n_gap   = tok_after - 17'd15;
        n_phase = PH_LEXT;
        n_fail  = !tok_run_fits;
      end else if (!tok_run_fits) begin
        n_fail = 1'b1;
      end else begin
        n_rb = tok_take;
        n_run = {13'd0, tok_lit - tok_take};
        n_rem = tok_after - {13'd0, tok_take};
        n_gap = tok_after - {13'd0, tok_lit};
        n_phase = PH_LIT;
        n_ends = (tok_after == {13'd0, tok_lit}) && (tok_take == tok_lit);
      end
    end
  end

  // the decoders have finished, so a symbol that is still missing never comes
  wire starved = n_stall && rb_dec_done;
  wire step_fail = n_fail || starved;

  // a run that completes before the failure point still goes out
  wire keep_lits = n_fail && (rb_phase == PH_LIT);
  wire [3:0] eff_ra = (!step_fail || keep_lits) ? n_ra : 4'd0;
  wire [2:0] eff_ns = step_fail ? 3'd0 : n_ns;
  wire [3:0] eff_rb = step_fail ? 4'd0 : n_rb;
  wire [3:0] lit_taken = eff_ra + eff_rb;
  wire [2:0] seq_taken = eff_ns;
  wire [16:0] lit_left_next = rb_lit_left - {13'd0, lit_taken};
  wire [16:0] seq_left_next = rb_seq_left - {14'd0, seq_taken};
  wire step_live = (rb_phase != PH_IDLE) && (rb_phase != PH_END);
  wire step_final = !step_fail && (n_rem == 0) && step_live;
  wire counts_bad = n_ends && ((lit_left_next != 0) || (seq_left_next != 0));
  wire final_bad = step_final && (!n_ends || counts_bad) && (rb_phase != PH_ZERO);
  wire [3:0] fail_kind = (starved && rb_dec_rej != EN_HFD_REJ_NONE) ? rb_dec_rej : EN_HFD_REJ_PARSE;
  wire step_emits = n_zero ? (n_zbytes != 0) : ((eff_ra != 0) || (eff_ns != 0) || (eff_rb != 0));

  reg [2:0] ready_lit_index;
  reg [1:0] ready_seq_index;
  integer k;

  always @(*) begin
    lit_ready = 8'd0;
    seq_ready = 4'd0;
    ready_lit_index = 3'd0;
    ready_seq_index = 2'd0;
    if (s1_en) begin
      for (k = 0; k < 8; k = k + 1) begin
        ready_lit_index = rb_lit_rot + k[2:0];
        if (k[3:0] < lit_taken) begin
          lit_ready[ready_lit_index] = 1'b1;
        end
      end
      for (k = 0; k < 4; k = k + 1) begin
        ready_seq_index = rb_seq_rot + k[1:0];
        if (k[2:0] < seq_taken) begin
          seq_ready[ready_seq_index] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_phase <= PH_IDLE;
      rb_run <= 17'd0;
      rb_rem <= 17'd0;
      rb_gap <= 17'd0;
      rb_match15 <= 1'b0;
      rb_lit_left <= 17'd0;
      rb_seq_left <= 17'd0;
      rb_lit_rot <= 3'd0;
      rb_seq_rot <= 2'd0;
      rb_fail <= 1'b0;
      rb_fail_kind <= 4'd0;
      rb_dec_done <= 1'b0;
      rb_dec_rej <= 4'd0;
      rb_d_valid <= 1'b0;
      rb_c_valid <= 1'b0;
      rb_c_crced <= 1'b0;
      flush <= 1'b0;
    end else begin
      flush <= 1'b0;

      if (start) begin
        rb_phase <= (start_kind != EN_HFD_REJ_NONE) ? PH_ZERO : (start_raw ? PH_RAW : PH_TOKEN);
        rb_rem <= start_n;
        rb_run <= 17'd0;
        rb_gap <= 17'd0;
        rb_match15 <= 1'b0;
        rb_lit_left <= start_lit;
        rb_seq_left <= start_seq;
        rb_lit_rot <= 3'd0;
        rb_seq_rot <= 2'd0;
        rb_fail <= (start_kind != EN_HFD_REJ_NONE);
        rb_fail_kind <= start_kind;
        rb_dec_done <= (start_kind != EN_HFD_REJ_NONE);
        rb_dec_rej <= EN_HFD_REJ_NONE;
      end else begin
        if (dec_valid) begin
          rb_dec_done <= 1'b1;
          rb_dec_rej  <= dec_rej;
        end

        if (c_go && rb_c_final) begin
          rb_phase <= PH_IDLE;
        end

        if (s1_en && step_live) begin
          rb_lit_left <= lit_left_next;
          rb_seq_left <= seq_left_next;
          rb_lit_rot  <= rb_lit_rot + lit_taken[2:0];
          rb_seq_rot  <= rb_seq_rot + seq_taken[1:0];
          if (step_fail) begin
            rb_fail <= 1'b1;
            rb_fail_kind <= fail_kind;
            flush <= !rb_dec_done;
            rb_rem <= rb_rem - {13'd0, eff_ra};
            rb_phase <= PH_ZERO;
          end else if (step_final) begin
            rb_rem   <= 17'd0;
            rb_phase <= PH_END;
            if (final_bad) begin
              rb_fail <= 1'b1;
              rb_fail_kind <= EN_HFD_REJ_PARSE;
              flush <= !rb_dec_done;
            end
          end else begin
            rb_phase <= n_phase;
            rb_run <= n_run;
            rb_rem <= n_rem;
            rb_gap <= n_gap;
            rb_match15 <= n_match15;
          end
        end
      end

      if (s1_en) begin
        rb_d_valid <= !start && step_emits && step_live;
      end

      if (c_go || !rb_c_valid) begin
        rb_c_valid <= d_go;
        rb_c_crced <= 1'b0;
      end else if (rb_c_valid) begin
        rb_c_crced <= 1'b1;
      end
    end
  end

  // decisions
  always @(posedge clk) begin
    if (s1_en) begin
      rb_d_lits <= lw_sym;
      rb_d_seq <= qw_sym;
      rb_d_ra <= eff_ra;
      rb_d_ns <= eff_ns;
      rb_d_rb <= eff_rb;
      rb_d_zero <= n_zero;
      rb_d_zbytes <= n_zbytes;
      rb_d_final <= step_final;
    end
  end

  // source word assembly
  reg [95:0] asm_data;
  reg [3:0] asm_bytes;
  reg [1:0] asm_seq_index;
  reg [2:0] asm_lit_index;
  reg [3:0] asm_seq_end;
  reg [3:0] asm_end;
  integer m;
  always @(*) begin
    asm_data = 96'd0;
    asm_seq_end = rb_d_ra + {1'b0, rb_d_ns};
    asm_end = asm_seq_end + rb_d_rb;
    asm_bytes = rb_d_zero ? rb_d_zbytes : asm_end;
    asm_seq_index = 2'd0;
    asm_lit_index = 3'd0;
    if (!rb_d_zero) begin
      for (m = 0; m < 12; m = m + 1) begin
        asm_seq_index = m[1:0] - rb_d_ra[1:0];
        asm_lit_index = m[2:0] - rb_d_ns;
        if (m[3:0] < rb_d_ra) begin
          asm_data[8*m+:8] = rb_d_lits[{m[2:0], 3'b000}+:8];
        end else if (m[3:0] < asm_seq_end) begin
          asm_data[8*m+:8] = rb_d_seq[{asm_seq_index, 3'b000}+:8];
        end else if (m[3:0] < asm_end) begin
          asm_data[8*m+:8] = rb_d_lits[{asm_lit_index, 3'b000}+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (d_go) begin
      rb_c_data  <= asm_data;
      rb_c_bytes <= asm_bytes;
      rb_c_final <= rb_d_final;
    end
  end

  // crc of the source form
  wire [31:0] crc_next;
  en_crc32c_32 u_crc (
      .crc_in (rb_crc),
      .data   ({160'd0, rb_c_data}),
      .bytes  ({2'b00, rb_c_bytes}),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    if (start) begin
      rb_crc <= 32'hFFFFFFFF;
      rb_crc_want <= start_crc;
    end else if (rb_c_valid && !rb_c_crced) begin
      rb_crc <= crc_next;
    end
  end

  reg [3:0] result;
  always @(*) begin
    if (rb_fail) begin
      result = rb_fail_kind;
    end else if (rb_dec_rej != EN_HFD_REJ_NONE) begin
      result = rb_dec_rej;
    end else if (~rb_crc != rb_crc_want) begin
      result = EN_HFD_REJ_CRC;
    end else begin
      result = EN_HFD_REJ_NONE;
    end
  end

  assign src_valid = c_release;
  assign src_data = rb_c_data;
  assign src_bytes = rb_c_bytes;
  assign src_last = rb_c_final;
  assign src_rej = result;
  assign busy = (rb_phase != PH_IDLE);

endmodule

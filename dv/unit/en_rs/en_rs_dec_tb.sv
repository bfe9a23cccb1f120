// covers: REQ-RS-001 REQ-RS-002 REQ-RS-004 REQ-RS-020 REQ-RS-021 REQ-RS-022 REQ-RS-030 REQ-RS-031 REQ-RS-032 REQ-RS-033 REQ-RS-034 REQ-RS-035 REQ-RS-036 REQ-RS-037 REQ-RS-038 REQ-RS-039 REQ-RS-040 REQ-RS-041 REQ-RS-042 REQ-RS-043
module en_rs_dec_tb;

  localparam int MAX_REGS = 256;
  localparam int MAX_CMD = 4096;
  localparam int MAX_DAT = 400000;
  localparam int MAX_PAR = 100000;
  localparam int MAX_CHK = 4096;
  localparam int MAX_ENC = 200000;
  localparam int WATCHDOG = 4000000;
  localparam int REWRITE_WORDS = 17;
  localparam int HIT_SETUP = 2;
  localparam int MISS_SETUP = 19;
  localparam int MAX_SWEEP = 64;
  localparam int SWEEP_LEAD = 8;

  logic         clk = 1'b0;
  logic         rst_n;

  logic         creg_valid;
  logic         creg_write;
  logic [ 15:0] creg_addr;
  logic [ 31:0] creg_wdata;
  logic         creg_done;
  logic [ 31:0] creg_rdata;
  logic         creg_err;
  logic [ 39:0] prof_cfg_k;
  logic [ 23:0] prof_cfg_m;
  logic [  7:0] prof_cfg_valid;
  logic [ 23:0] prof_cfg_l;
  logic [511:0] prof_support;
  logic         dec_busy;
  logic         enc_busy;
  logic         enc_borrow;

  logic         enc_dat_valid;
  logic         enc_dat_ready;
  logic [285:0] enc_dat_bus;
  logic         enc_par_valid;
  logic         enc_par_ready;
  logic [255:0] enc_par_data;
  logic [  1:0] enc_par_row;
  logic         enc_par_last;

  logic         dec_cmd_valid;
  logic         dec_cmd_ready;
  logic [143:0] dec_cmd_bus;
  logic         dec_dat_valid;
  logic         dec_dat_ready;
  logic [280:0] dec_dat_bus;
  logic         dec_par_valid;
  logic         dec_par_ready;
  logic [255:0] dec_par_data;
  logic [  1:0] dec_par_row;
  logic         dec_par_last;
  logic         dec_chk_valid;
  logic         dec_chk_ready;
  logic [  3:0] dec_chk_bad;

  always #1 clk = ~clk;

  logic dec_solve_valid;
  logic dec_singular;

  en_rs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .creg_valid     (creg_valid),
      .creg_write     (creg_write),
      .creg_addr      (creg_addr),
      .creg_wdata     (creg_wdata),
      .creg_done      (creg_done),
      .creg_rdata     (creg_rdata),
      .creg_err       (creg_err),
      .prof_busy      (8'd0),
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_cfg_l     (prof_cfg_l),
      .prof_cfg_valid (prof_cfg_valid),
      .prof_support   (prof_support),
      .dec_busy       (dec_busy),
      .enc_busy       (enc_busy),
      .enc_borrow     (enc_borrow),
      .enc_dat_valid  (enc_dat_valid),
      .enc_dat_ready  (enc_dat_ready),
      .enc_dat_data   (enc_dat_bus[255:0]),
      .enc_dat_col    (enc_dat_bus[259:256]),
      .enc_dat_word   (enc_dat_bus[268:260]),
      .enc_dat_profile(enc_dat_bus[271:269]),
      .enc_dat_m      (enc_dat_bus[274:272]),
      .enc_dat_last   (enc_dat_bus[275]),
      .enc_dat_words  (enc_dat_bus[285:276]),
      .enc_par_valid  (enc_par_valid),
      .enc_par_ready  (enc_par_ready),
      .enc_par_data   (enc_par_data),
      .enc_par_row    (enc_par_row),
      .enc_par_last   (enc_par_last),
      .dec_cmd_valid  (dec_cmd_valid),
      .dec_cmd_ready  (dec_cmd_ready),
      .dec_cmd_check  (dec_cmd_bus[0]),
      .dec_cmd_profile(dec_cmd_bus[3:1]),
      .dec_cmd_erase  (dec_cmd_bus[19:4]),
      .dec_cmd_surv   (dec_cmd_bus[39:20]),
      .dec_dat_valid  (dec_dat_valid),
      .dec_dat_ready  (dec_dat_ready),
      .dec_dat_data   (dec_dat_bus[255:0]),
      .dec_dat_col    (dec_dat_bus[260:256]),
      .dec_dat_word   (dec_dat_bus[269:261]),
      .dec_dat_last   (dec_dat_bus[270]),
      .dec_dat_words  (dec_dat_bus[280:271]),
      .dec_par_valid  (dec_par_valid),
      .dec_par_ready  (dec_par_ready),
      .dec_par_data   (dec_par_data),
      .dec_par_row    (dec_par_row),
      .dec_par_last   (dec_par_last),
      .dec_chk_valid  (dec_chk_valid),
      .dec_chk_ready  (dec_chk_ready),
      .dec_chk_bad    (dec_chk_bad),
      .dec_solve_valid(dec_solve_valid),
      .dec_singular   (dec_singular)
  );

  logic  [ 47:0] reg_mem    [ MAX_REGS];
  logic  [ 47:0] rewrite_mem[ MAX_REGS];
  logic  [143:0] cmd_mem    [  MAX_CMD];
  logic  [280:0] dat_mem    [  MAX_DAT];
  logic  [259:0] par_mem    [  MAX_PAR];
  logic  [103:0] sweep_mem  [MAX_SWEEP];
  logic  [  3:0] chk_mem    [  MAX_CHK];
  logic  [285:0] enc_in_mem [  MAX_ENC];
  logic  [258:0] enc_exp_mem[  MAX_ENC];
  logic  [ 31:0] count_mem  [       10];
  int            n_regs;
  int            n_cmd;
  int            n_dat;
  int            n_par;
  int            n_chk;
  int            n_enc_in;
  int            n_enc_exp;
  int            reset_at;
  int            n_sweep;
  int            n_singular;
  int            errors = 0;
  int            cycles = 0;
  int            in_rate;
  int            out_rate;
  bit            do_reset;
  string         build;

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  logic feed = 1'b0;
  logic enc_pause = 1'b0;
  logic dec_pause = 1'b0;
  logic enc_first = 1'b1;
  logic dec_first = 1'b1;

  // encoder source
  int   enc_index;

  assign enc_dat_bus = enc_in_mem[enc_index];

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      enc_dat_valid <= 1'b0;
      enc_index     <= 0;
    end else if (enc_dat_valid && enc_dat_ready) begin
      enc_index <= enc_index + 1;
      enc_dat_valid <= (enc_index + 1 < n_enc_in) && !(enc_pause && enc_dat_bus[275]) &&
          ($urandom % 100 < in_rate);
    end else if (!enc_dat_valid) begin
      enc_dat_valid <= (enc_index < n_enc_in) && !(enc_pause && enc_first) &&
          ($urandom % 100 < in_rate);
    end
  end

  // column source
  int dat_index;

  assign dec_dat_bus = dat_mem[dat_index];

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      dec_dat_valid <= 1'b0;
      dat_index     <= 0;
    end else if (dec_dat_valid && dec_dat_ready) begin
      dat_index <= dat_index + 1;
      dec_dat_valid <= (dat_index + 1 < n_dat) && !(dec_pause && dec_dat_bus[270]) &&
          ($urandom % 100 < in_rate);
    end else if (!dec_dat_valid) begin
      dec_dat_valid <= (dat_index < n_dat) && !(dec_pause && dec_first) &&
          ($urandom % 100 < in_rate);
    end
  end

  // command source, held at a barrier until every earlier result is in and the profile is reloaded
  int   cmd_index;
  int   par_index;
  int   chk_index;
  int   barrier_count;
  // the two requests start low, so the helper loops never see a request before the first reset
  logic barrier_req = 1'b0;
  logic barrier_done;
  logic sweep_req = 1'b0;
  logic sweep_go;
  logic sweep_busy;

  assign dec_cmd_bus = cmd_mem[cmd_index];

  wire cmd_barrier = dec_cmd_bus[40];
  wire [1:0] cmd_hold = dec_cmd_bus[140:139];
  wire cmd_clear = dat_index == int'(dec_cmd_bus[74:43]) &&
      par_index == int'(dec_cmd_bus[106:75]) && chk_index == int'(dec_cmd_bus[138:107]);

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      dec_cmd_valid <= 1'b0;
      cmd_index     <= 0;
      barrier_req   <= 1'b0;
      sweep_req     <= 1'b0;
    end else if (dec_cmd_valid && dec_cmd_ready) begin
      cmd_index     <= cmd_index + 1;
      dec_cmd_valid <= 1'b0;
    end else if (!dec_cmd_valid && cmd_index < n_cmd) begin
      if (cmd_hold == 2'd1) begin
        if (sweep_go) begin
          sweep_req     <= 1'b0;
          dec_cmd_valid <= 1'b1;
        end else if (cmd_clear && !sweep_busy) begin
          sweep_req <= 1'b1;
        end
      end else if (cmd_hold == 2'd2) begin
        dec_cmd_valid <= cmd_clear && !sweep_busy && !sweep_req;
      end else if (!cmd_barrier) begin
        dec_cmd_valid <= $urandom % 100 < in_rate;
      end else if (barrier_done) begin
        barrier_req   <= 1'b0;
        dec_cmd_valid <= 1'b1;
      end else if (cmd_clear && !barrier_req) begin
        barrier_req <= 1'b1;
      end
    end
  end

  // result sinks
  int enc_out_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_par_ready <= 1'b0;
      dec_par_ready <= 1'b0;
      dec_chk_ready <= 1'b0;
      enc_out_index <= 0;
      par_index     <= 0;
      chk_index     <= 0;
    end else begin
      enc_par_ready <= $urandom % 100 < out_rate;
      dec_par_ready <= $urandom % 100 < out_rate;
      dec_chk_ready <= $urandom % 100 < out_rate;
      if (enc_par_valid && enc_par_ready) begin
        if (enc_out_index >= n_enc_exp) begin
          $error("parity word %0d beyond the expected %0d", enc_out_index, n_enc_exp);
          errors++;
        end else if ({enc_par_last, enc_par_row, enc_par_data} !== enc_exp_mem[enc_out_index]) begin
          $error("parity word %0d: got row %0d last %0d %h, expected %h", enc_out_index,
                 enc_par_row, enc_par_last, enc_par_data, enc_exp_mem[enc_out_index]);
          errors++;
        end
        enc_out_index <= enc_out_index + 1;
      end
      if (dec_par_valid && dec_par_ready) begin
        if (par_index >= n_par) begin
          $error("rebuilt word %0d beyond the expected %0d", par_index, n_par);
          errors++;
        end else if (!par_mem[par_index][259] &&
                     {dec_par_last, dec_par_row, dec_par_data} !== par_mem[par_index][258:0]) begin
          $error("rebuilt word %0d: got row %0d last %0d %h, expected row %0d last %0d %h",
                 par_index, dec_par_row, dec_par_last, dec_par_data, par_mem[par_index][257:256],
                 par_mem[par_index][258], par_mem[par_index][255:0]);
          errors++;
        end
        par_index <= par_index + 1;
      end
      if (dec_chk_valid && dec_chk_ready) begin
        if (chk_index >= n_chk) begin
          $error("check entry %0d beyond the expected %0d", chk_index, n_chk);
          errors++;
        end else if (dec_chk_bad !== chk_mem[chk_index]) begin
          $error("check entry %0d: got bad rows %b, expected %b", chk_index, dec_chk_bad,
                 chk_mem[chk_index]);
          errors++;
        end
        chk_index <= chk_index + 1;
      end
    end
  end

  // role activity: every combination of the two busy inputs in turn, and either source paused
  // now and then so that the other role finds both banks free
  int phase_left = 0;
  int combo = 0;
  int starts[4][2];
  int enc_borrows = 0;
  int dec_borrows = 0;

  always @(posedge clk) begin
    if (phase_left == 0) begin
      combo      <= (combo + 1) % 4;
      phase_left <= 300 + $urandom % 3000;
      enc_pause  <= $urandom % 3 == 0;
      dec_pause  <= $urandom % 3 == 0;
    end else begin
      phase_left <= phase_left - 1;
    end
  end

  assign enc_busy = combo[1];
  assign dec_busy = combo[0];

  always @(posedge clk) begin
    if (rst_n && feed) begin
      if (dut.in_fire && !dut.fill_open) begin
        starts[combo][0]++;
        if (dut.in_bank) begin
          enc_borrows++;
          if (dec_busy) begin
            $error("encoder took bank 1 while the decoder is busy");
            errors++;
          end
        end
      end
      if (dut.dec_start) begin
        starts[combo][1]++;
        if (!dut.dec_start_pick) begin
          dec_borrows++;
          if (enc_busy) begin
            $error("decoder took bank 0 while the encoder is busy");
            errors++;
          end
        end
      end
    end
  end

  // no stall inside a stripe, and fill beside drain for each role
  logic enc_overlap = 1'b0;
  logic dec_overlap = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      enc_first <= 1'b1;
      dec_first <= 1'b1;
    end else begin
      if (enc_dat_valid && enc_dat_ready) enc_first <= enc_dat_bus[275];
      if (dec_dat_valid && dec_dat_ready) dec_first <= dec_dat_bus[270];
      if (enc_dat_valid && !enc_dat_ready && !enc_first) begin
        $error("enc_dat stalled inside a stripe at word %0d", enc_index);
        errors++;
      end
      if (dec_dat_valid && !dec_dat_ready && !dec_first) begin
        $error("dec_dat stalled inside a stripe at word %0d", dat_index);
        errors++;
      end
      for (int b = 0; b < 2; b++) begin
        if (dut.bank_state[b] == 2'd3 && dut.bank_state[1-b] == 2'd1 &&
            dut.bank_role[b] == dut.bank_role[1-b]) begin
          if (dut.bank_role[b]) dec_overlap <= 1'b1;
          else enc_overlap <= 1'b1;
        end
      end
    end
  end

  // inverse cache: hit or miss as the model expects, and the cost of each
  int cmd_taken;
  logic [1:0] cmd_expect;
  int setup_start;
  int hits = 0;
  int misses = 0;
  int miss_cycles = 0;
  int hit_cycles = 0;

  // singular matrices: one setup result per command, flagged as galois predicts
  logic cmd_singular;
  int solves;
  int singular_seen;

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      cmd_taken     <= 0;
      solves        <= 0;
      singular_seen <= 0;
    end else begin
      if (dec_cmd_valid && dec_cmd_ready) begin
        cmd_taken    <= cmd_taken + 1;
        cmd_expect   <= dec_cmd_bus[42:41];
        cmd_singular <= dec_cmd_bus[141];
        setup_start  <= cycles;
      end
      if (dec_solve_valid) begin
        solves <= solves + 1;
        if (solves != cmd_taken - 1) begin
          $error("command %0d: setup result %0d", cmd_taken - 1, solves);
          errors++;
        end
        if (dec_singular !== cmd_singular) begin
          $error("command %0d: singular %0d, expected %0d", cmd_taken - 1, dec_singular,
                 cmd_singular);
          errors++;
        end
        if (dec_singular) singular_seen <= singular_seen + 1;
      end
      if (dut.u_dec.su_state == 3'd2 && !dut.u_dec.cmd_check) begin
        if (cmd_expect == 2'd0 && !dut.u_dec.dx_hit) begin
          $error("command %0d: cache miss where a hit was expected", cmd_taken - 1);
          errors++;
        end
        if (cmd_expect == 2'd1 && dut.u_dec.dx_hit) begin
          $error("command %0d: cache hit where a miss was expected", cmd_taken - 1);
          errors++;
        end
      end
      if (dut.u_dec.slot_write) begin
        if (dut.u_dec.cmd_check) begin
          if (cycles - setup_start > hit_cycles) hit_cycles = cycles - setup_start;
        end else if (cmd_expect == 2'd0) begin
          hits++;
          if (cycles - setup_start > hit_cycles) hit_cycles = cycles - setup_start;
        end else begin
          misses++;
          if (cycles - setup_start > miss_cycles) miss_cycles = cycles - setup_start;
        end
      end
    end
  end

  task automatic creg(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                      output logic [31:0] rdata, output logic err);
    @(negedge clk);
    creg_valid = 1'b1;
    creg_write = write;
    creg_addr  = addr;
    creg_wdata = wdata;
    @(negedge clk);
    creg_valid = 1'b0;
    while (!creg_done) @(negedge clk);
    rdata = creg_rdata;
    err   = creg_err;
  endtask

  task automatic load_profiles();
    logic [31:0] rdata;
    logic        err;
    for (int i = 0; i < n_regs; i++) begin
      creg(1'b1, reg_mem[i][47:32], reg_mem[i][31:0], rdata, err);
      if (err) begin
        $error("write %h refused", reg_mem[i][47:32]);
        errors++;
      end
    end
  endtask

  // profile reloads at barriers
  initial begin
    logic [31:0] rdata;
    logic        err;
    barrier_done  = 1'b0;
    barrier_count = 0;
    forever begin
      @(posedge clk);
      if (barrier_req && !barrier_done) begin
        // an entry with address 0 leaves its word as it was
        for (int i = 0; i < REWRITE_WORDS; i++) begin
          if (rewrite_mem[REWRITE_WORDS*barrier_count+i][47:32] != 16'd0) begin
            creg(1'b1, rewrite_mem[REWRITE_WORDS*barrier_count+i][47:32],
                 rewrite_mem[REWRITE_WORDS*barrier_count+i][31:0], rdata, err);
            if (err) begin
              $error("rewrite %h refused", rewrite_mem[REWRITE_WORDS*barrier_count+i][47:32]);
              errors++;
            end
          end
        end
        barrier_count++;
        @(negedge clk);
        barrier_done = 1'b1;
        @(posedge clk);
        @(negedge clk);
        barrier_done = 1'b0;
      end
    end
  end

  // swept coefficient write
  // the word is first rewritten with its own value to empty the cache, so the rebuild misses
  int sweep_index = 0;
  int sweep_cmd_cycle;
  int sweep_write_cycle;
  int sweep_coincide = 0;
  int sweep_first;
  int sweep_last;

  always @(posedge clk) begin
    if (rst_n && feed) begin
      if (dec_cmd_valid && dec_cmd_ready && cmd_hold == 2'd1) sweep_cmd_cycle = cycles;
      if (creg_valid && creg_write && sweep_busy) sweep_write_cycle = cycles;
      if (dut.u_dec.u_cache.ins_valid && dut.u_dec.u_cache.flush_valid &&
          dut.u_dec.u_cache.ins_profile == dut.u_dec.u_cache.flush_profile) begin
        sweep_coincide++;
      end
    end
  end

  initial begin
    logic [31:0] rdata;
    logic        err;
    int          offset;
    sweep_go   = 1'b0;
    sweep_busy = 1'b0;
    forever begin
      @(posedge clk);
      if (sweep_req && !sweep_busy) begin
        sweep_busy = 1'b1;
        offset = int'($signed(sweep_mem[sweep_index][7:0]));
        creg(1'b1, sweep_mem[sweep_index][23:8], sweep_mem[sweep_index][55:24], rdata, err);
        if (err) begin
          $error("sweep %0d: flush write refused", sweep_index);
          errors++;
        end
        fork
          begin
            repeat (SWEEP_LEAD) @(negedge clk);
            sweep_go = 1'b1;
            @(negedge clk);
            sweep_go = 1'b0;
          end
          begin
            repeat (SWEEP_LEAD + offset) @(negedge clk);
            creg(1'b1, sweep_mem[sweep_index][71:56], sweep_mem[sweep_index][103:72], rdata, err);
            if (err) begin
              $error("sweep %0d: coefficient write refused", sweep_index);
              errors++;
            end
          end
        join
        @(negedge clk);
        if (sweep_write_cycle - sweep_cmd_cycle != offset) begin
          $error("sweep %0d: write %0d cycles from the command, intended %0d", sweep_index,
                 sweep_write_cycle - sweep_cmd_cycle, offset);
          errors++;
        end
        if (sweep_index == 0) sweep_first = offset;
        sweep_last = offset;
        sweep_index++;
        sweep_busy = 1'b0;
      end
    end
  end

  initial begin
    if (!$value$plusargs("build=%s", build)) $fatal(1, "missing +build=");
    do_reset = $test$plusargs("reset");
    if (!$value$plusargs("in_rate=%d", in_rate)) in_rate = 90;
    if (!$value$plusargs("out_rate=%d", out_rate)) out_rate = 85;
    $readmemh({build, "/rsd_count.hex"}, count_mem);
    n_regs    = count_mem[0];
    n_cmd     = count_mem[2];
    n_dat     = count_mem[3];
    n_par     = count_mem[4];
    n_chk     = count_mem[5];
    n_enc_in  = count_mem[6];
    n_enc_exp = count_mem[7];
    reset_at  = count_mem[8];
    n_sweep   = count_mem[9];
    $readmemh({build, "/rsd_regs.hex"}, reg_mem);
    $readmemh({build, "/rsd_rewrite.hex"}, rewrite_mem);
    $readmemh({build, "/rsd_cmd.hex"}, cmd_mem);
    $readmemh({build, "/rsd_dat.hex"}, dat_mem);
    $readmemh({build, "/rsd_par.hex"}, par_mem);
    $readmemh({build, "/rsd_chk.hex"}, chk_mem);
    $readmemh({build, "/rsd_sweep.hex"}, sweep_mem);
    $readmemh({build, "/rsd_enc_in.hex"}, enc_in_mem);
    $readmemh({build, "/rsd_enc_exp.hex"}, enc_exp_mem);

    // a file that is short or has a line that does not parse leaves words unknown
    for (int i = 0; i < 10; i++)
    if ($isunknown(count_mem[i])) $fatal(1, "%s/rsd_count.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_regs; i++)
    if ($isunknown(reg_mem[i])) $fatal(1, "%s/rsd_regs.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < count_mem[1]; i++)
    if ($isunknown(rewrite_mem[i])) $fatal(1, "%s/rsd_rewrite.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_cmd; i++)
    if ($isunknown(cmd_mem[i])) $fatal(1, "%s/rsd_cmd.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_dat; i++)
    if ($isunknown(dat_mem[i])) $fatal(1, "%s/rsd_dat.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_par; i++)
    if ($isunknown(par_mem[i])) $fatal(1, "%s/rsd_par.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_chk; i++)
    if ($isunknown(chk_mem[i])) $fatal(1, "%s/rsd_chk.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_sweep; i++)
    if ($isunknown(sweep_mem[i])) $fatal(1, "%s/rsd_sweep.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_enc_in; i++)
    if ($isunknown(enc_in_mem[i])) $fatal(1, "%s/rsd_enc_in.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_enc_exp; i++)
    if ($isunknown(enc_exp_mem[i])) $fatal(1, "%s/rsd_enc_exp.hex: word %0d missing or unparsed", build, i);
    if (n_par + n_chk + n_enc_exp == 0) $fatal(1, "%s: no expected output", build);

    rst_n      = 1'b0;
    creg_valid = 1'b0;
    creg_write = 1'b0;
    creg_addr  = 16'd0;
    creg_wdata = 32'd0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    load_profiles();
    @(posedge clk);
    feed <= 1'b1;

    // reset in mid-stripe, then the whole stream again from a clean start
    if (do_reset) begin
      while (dat_index < reset_at || enc_index == 0 || !dut.fill_open) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      feed  = 1'b0;
      repeat (3) @(posedge clk);
      @(negedge clk);
      if (enc_par_valid || dec_par_valid || dec_chk_valid || enc_dat_ready !== 1'b1 ||
          dut.bank_state[0] != 2'd0 || dut.bank_state[1] != 2'd0 || prof_cfg_valid != 8'd0) begin
        $error("state left over in reset");
        errors++;
      end
      rst_n = 1'b1;
      @(negedge clk);
      if (!dec_cmd_ready || dec_dat_ready) begin
        $error("decoder not idle after reset: cmd_ready %0d dat_ready %0d", dec_cmd_ready,
               dec_dat_ready);
        errors++;
      end
      barrier_count = 0;
      load_profiles();
      @(posedge clk);
      feed <= 1'b1;
      $display("reset at column word %0d, stream restarted", reset_at);
    end

    while (par_index < n_par || chk_index < n_chk || enc_out_index < n_enc_exp) @(posedge clk);
    repeat (200) @(posedge clk);

    if (enc_par_valid || dec_par_valid || dec_chk_valid) begin
      $error("results left over after the last expected one");
      errors++;
    end
    if (enc_index != n_enc_in || dat_index != n_dat || cmd_index != n_cmd) begin
      $error("inputs not all taken: enc %0d/%0d dat %0d/%0d cmd %0d/%0d", enc_index, n_enc_in,
             dat_index, n_dat, cmd_index, n_cmd);
      errors++;
    end
    if (n_sweep > 0) begin
      $display("sweep: %0d writes from %0d to %0d cycles after the command, %0d inserts flushed",
               sweep_index, sweep_first, sweep_last, sweep_coincide);
      if (sweep_index != n_sweep || sweep_coincide == 0) begin
        $error("sweep incomplete: %0d of %0d writes, %0d inserts flushed in their own cycle",
               sweep_index, n_sweep, sweep_coincide);
        errors++;
      end
    end else begin
      if (!enc_overlap || !dec_overlap) begin
        $error("fill beside drain not seen: encoder %0d decoder %0d", enc_overlap, dec_overlap);
        errors++;
      end
      for (int c = 0; c < 4; c++) begin
        $display("enc_busy %0d dec_busy %0d: %0d encoder and %0d decoder stripes started", c / 2,
                 c % 2, starts[c][0], starts[c][1]);
        if (starts[c][0] == 0 || starts[c][1] == 0) begin
          $error("no traffic of both roles with enc_busy %0d dec_busy %0d", c / 2, c % 2);
          errors++;
        end
      end
      if (enc_borrows == 0 || dec_borrows == 0) begin
        $error("borrowing not seen: encoder %0d decoder %0d", enc_borrows, dec_borrows);
        errors++;
      end
    end
    n_singular = 0;
    for (int c = 0; c < n_cmd; c++) n_singular += int'(cmd_mem[c][141]);
    $display("setup: %0d results, %0d of them singular", solves, singular_seen);
    if (solves != n_cmd || singular_seen != n_singular) begin
      $error("setup results: %0d of %0d, singular %0d of %0d", solves, n_cmd, singular_seen,
             n_singular);
      errors++;
    end
    $display("setup: %0d hits, longest hit or check %0d cycles; %0d misses, longest %0d cycles",
             hits, hit_cycles, misses, miss_cycles);
    if (hit_cycles > HIT_SETUP || miss_cycles > MISS_SETUP) begin
      $error("command setup longer than %0d cycles on a hit or check or %0d on a miss", HIT_SETUP,
             MISS_SETUP);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule

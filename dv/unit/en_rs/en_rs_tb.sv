// covers: REQ-RS-001 REQ-RS-002 REQ-RS-004 REQ-RS-005 REQ-RS-006 REQ-RS-010 REQ-RS-011 REQ-RS-012 REQ-RS-013 REQ-RS-014 REQ-RS-015 REQ-RS-016 REQ-RS-020 REQ-RS-021 REQ-RS-022
module en_rs_tb;

  localparam int MAX_REGS = 1024;
  localparam int MAX_IN = 200000;
  localparam int MAX_OUT = 200000;
  localparam int WATCHDOG = 2000000;
  localparam int LRC_PROFILE = 3;
  localparam logic [15:0] LRC_PAGE = 16'h4300;

  // RS(16,4) with c(r, j) = 1 / ((16 + r) ^ j), four COEF words per row
  localparam logic [31:0] RS16_COEF[16] = '{
      32'h58c072d8, 32'h664c3ee0, 32'h8055de90, 32'h2a4b83a0,
      32'hc058d872, 32'h4c66e03e, 32'h558090de, 32'h4b2aa083,
      32'h72d858c0, 32'h3ee0664c, 32'hde908055, 32'h83a02a4b,
      32'hd872c058, 32'he03e4c66, 32'h90de5580, 32'ha0834b2a
  };
  // LRC(12,2,2), COEF words 0 to 2 of each row
  localparam logic [31:0] LRC_COEF[12] = '{
      32'h01010101, 32'h00000101, 32'h00000000,
      32'h00000000, 32'h01010000, 32'h01010101,
      32'h965daa3d, 32'h98dd9dad, 32'hba7aa747,
      32'h5d963daa, 32'hdd98ad9d, 32'h7aba47a7
  };
  localparam logic [31:0] LRC_CFG = 32'h0002_040C;
  localparam logic [63:0] LRC_SUPPORT = 64'h0FFF_0FFF_0FC0_003F;

  logic         clk = 1'b0;
  logic         rst_n;

  logic         creg_valid;
  logic         creg_write;
  logic [ 15:0] creg_addr;
  logic [ 31:0] creg_wdata;
  logic         creg_done;
  logic [ 31:0] creg_rdata;
  logic         creg_err;
  logic [  7:0] prof_busy;
  logic [ 39:0] prof_cfg_k;
  logic [ 23:0] prof_cfg_m;
  logic [  7:0] prof_cfg_valid;
  logic [ 23:0] prof_cfg_l;
  logic [511:0] prof_support;
  logic         dec_busy;
  logic         enc_borrow;

  logic         enc_dat_valid;
  logic         enc_dat_ready;
  logic [285:0] enc_dat_bus;
  logic         enc_par_valid;
  logic         enc_par_ready;
  logic [255:0] enc_par_data;
  logic [  1:0] enc_par_row;
  logic         enc_par_last;

  always #1 clk = ~clk;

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
      .prof_busy      (prof_busy),
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_cfg_l     (prof_cfg_l),
      .prof_cfg_valid (prof_cfg_valid),
      .prof_support   (prof_support),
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
      .dec_busy       (dec_busy),
      .enc_busy       (1'b0),
      .dec_cmd_valid  (1'b0),
      .dec_cmd_ready  (),
      .dec_cmd_check  (1'b0),
      .dec_cmd_profile(3'd0),
      .dec_cmd_erase  (16'd0),
      .dec_cmd_surv   (20'd0),
      .dec_dat_valid  (1'b0),
      .dec_dat_ready  (),
      .dec_dat_data   (256'd0),
      .dec_dat_col    (5'd0),
      .dec_dat_word   (9'd0),
      .dec_dat_last   (1'b0),
      .dec_dat_words  (10'd0),
      .dec_par_valid  (),
      .dec_par_ready  (1'b1),
      .dec_par_data   (),
      .dec_par_row    (),
      .dec_par_last   (),
      .dec_chk_valid  (),
      .dec_chk_ready  (1'b1),
      .dec_chk_bad    ()
  );

  logic  [ 47:0] reg_mem       [MAX_REGS];
  logic  [285:0] in_mem        [  MAX_IN];
  logic  [259:0] exp_mem       [ MAX_OUT];
  logic  [ 31:0] count_mem     [       3];
  int            n_regs;
  int            n_in;
  int            n_out;
  int            errors = 0;
  int            cycles = 0;
  int            in_rate = 90;
  int            out_rate = 85;
  string         build;

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // stream source
  logic feed = 1'b0;
  int   in_index;

  assign enc_dat_bus = in_mem[in_index];

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      enc_dat_valid <= 1'b0;
      in_index      <= 0;
    end else if (enc_dat_valid && enc_dat_ready) begin
      in_index      <= in_index + 1;
      enc_dat_valid <= (in_index + 1 < n_in) && ($urandom % 100 < in_rate);
    end else if (!enc_dat_valid) begin
      enc_dat_valid <= (in_index < n_in) && ($urandom % 100 < in_rate);
    end
  end

  // parity sink
  int out_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_par_ready <= 1'b0;
      out_index     <= 0;
    end else begin
      enc_par_ready <= $urandom % 100 < out_rate;
      if (enc_par_valid && enc_par_ready) begin
        if (out_index >= n_out) begin
          $error("parity word %0d beyond the expected %0d", out_index, n_out);
          errors++;
        end else if ({enc_par_last, enc_par_row, enc_par_data} !== exp_mem[out_index]) begin
          $error("parity word %0d: got row %0d last %0d %h, expected row %0d last %0d %h",
                 out_index, enc_par_row, enc_par_last, enc_par_data, exp_mem[out_index][257:256],
                 exp_mem[out_index][258], exp_mem[out_index][255:0]);
          errors++;
        end
        out_index <= out_index + 1;
      end
    end
  end

  // stalls only at stripe starts, and overlap of fill and drain
  logic first_word = 1'b1;
  logic overlap_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && feed) begin
      if (enc_dat_valid && enc_dat_ready) first_word <= enc_dat_bus[275];
      if (enc_dat_valid && !enc_dat_ready && !first_word) begin
        $error("enc_dat stalled inside a stripe at word %0d", in_index);
        errors++;
      end
      if ((dut.bank_state[0] == 2'd3 && dut.bank_state[1] == 2'd1) ||
          (dut.bank_state[1] == 2'd3 && dut.bank_state[0] == 2'd1))
        overlap_seen <= 1'b1;
    end
  end

  // register shadow, compared with prof_cfg_l and prof_support on every cycle
  logic [31:0] shadow_coef[8][16];
  logic [ 4:0] shadow_k   [8];
  logic [ 2:0] shadow_l   [8];
  logic [511:0] shadow_support;
  logic [ 23:0] shadow_cfg_l;
  int           support_errors = 0;

  wire [2:0] write_profile = creg_addr[10:8];
  wire [5:0] write_offset = creg_addr[7:2];
  wire write_taken = creg_valid && creg_write && creg_addr[15:11] == 5'b01000 &&
      !prof_busy[write_profile] && (write_offset == 6'd0 || write_offset[5:4] == 2'b01);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 8; p++) begin
        shadow_k[p] <= '0;
        shadow_l[p] <= '0;
        for (int w = 0; w < 16; w++) shadow_coef[p][w] <= '0;
      end
    end else if (write_taken) begin
      if (write_offset == 6'd0) begin
        shadow_k[write_profile] <= creg_wdata[4:0];
        shadow_l[write_profile] <= creg_wdata[18:16];
      end else begin
        shadow_coef[write_profile][write_offset[3:0]] <= creg_wdata;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 8; p++) begin
      shadow_cfg_l[3*p+:3] = shadow_l[p];
      for (int r = 0; r < 4; r++) begin
        for (int j = 0; j < 16; j++) begin
          shadow_support[64*p+16*r+j] = j < shadow_k[p] &&
              shadow_coef[p][4*r+j/4][8*(j%4)+:8] != 8'd0;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n !== 1'bx && (prof_support !== shadow_support || prof_cfg_l !== shadow_cfg_l)) begin
      if (support_errors < 5) begin
        $error("prof_support or prof_cfg_l off the registers: got %h l %h, expected %h l %h",
               prof_support, prof_cfg_l, shadow_support, shadow_cfg_l);
      end
      support_errors++;
      errors++;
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

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    logic        err;
    creg(1'b0, addr, 32'd0, rdata, err);
    if (err || rdata !== value) begin
      $error("read %h: got %h err %0d, expected %h", addr, rdata, err, value);
      errors++;
    end
  endtask

  initial begin
    logic [31:0] rdata;
    logic        err;
    logic        refused;

    if (!$value$plusargs("build=%s", build)) $fatal(1, "missing +build=");
    $readmemh({build, "/rs_count.hex"}, count_mem);
    n_regs = count_mem[0];
    n_in   = count_mem[1];
    n_out  = count_mem[2];
    $readmemh({build, "/rs_regs.hex"}, reg_mem);
    $readmemh({build, "/rs_in.hex"}, in_mem);
    $readmemh({build, "/rs_exp.hex"}, exp_mem);

    // a file that is short or has a line that does not parse leaves words unknown
    for (int i = 0; i < 3; i++)
    if ($isunknown(count_mem[i])) $fatal(1, "%s/rs_count.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_regs; i++)
    if ($isunknown(reg_mem[i])) $fatal(1, "%s/rs_regs.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_in; i++)
    if ($isunknown(in_mem[i])) $fatal(1, "%s/rs_in.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_out; i++)
    if ($isunknown(exp_mem[i])) $fatal(1, "%s/rs_exp.hex: word %0d missing or unparsed", build, i);
    if (n_in == 0 || n_out == 0) $fatal(1, "%s: no input or no expected parity", build);

    rst_n      = 1'b0;
    creg_valid = 1'b0;
    creg_write = 1'b0;
    creg_addr  = 16'd0;
    creg_wdata = 32'd0;
    prof_busy  = 8'd0;
    dec_busy   = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // reset values
    if (prof_cfg_valid !== 8'd0) begin
      $error("profiles valid after reset: %b", prof_cfg_valid);
      errors++;
    end
    expect_reg(16'h4000, 32'd0);
    expect_reg(16'h4744, 32'd0);

    // load profiles
    for (int i = 0; i < n_regs; i++) begin
      creg(1'b1, reg_mem[i][47:32], reg_mem[i][31:0], rdata, err);
      if (err) begin
        $error("write %h refused", reg_mem[i][47:32]);
        errors++;
      end
    end
    for (int i = 0; i < n_regs; i++) begin
      expect_reg(reg_mem[i][47:32], reg_mem[i][31:0]);
    end
    for (int p = 0; p < 8; p++) begin
      if (!prof_cfg_valid[p] || prof_cfg_k[5*p+:5] !== reg_mem[17*p][4:0] ||
          prof_cfg_m[3*p+:3] !== reg_mem[17*p][10:8]) begin
        $error("prof_cfg %0d: valid %0d k %0d m %0d", p, prof_cfg_valid[p], prof_cfg_k[5*p+:5],
               prof_cfg_m[3*p+:3]);
        errors++;
      end
    end

    // writes to a busy profile are refused and change nothing
    prof_busy = 8'b0010_0100;
    creg(1'b1, 16'h4200, 32'h0000_0101, rdata, err);
    if (!err) begin
      $error("cfg write to busy profile 2 accepted");
      errors++;
    end
    creg(1'b1, 16'h4554, 32'hDEAD_BEEF, rdata, err);
    if (!err) begin
      $error("coef write to busy profile 5 accepted");
      errors++;
    end
    creg(1'b1, 16'h4358, 32'h0102_0304, rdata, err);
    if (err) begin
      $error("coef write to idle profile 3 refused");
      errors++;
    end
    expect_reg(16'h4358, 32'h0102_0304);
    creg(1'b1, 16'h4358, reg_mem[17*3+1+6][31:0], rdata, err);
    prof_busy = 8'd0;
    for (int i = 0; i < n_regs; i++) begin
      expect_reg(reg_mem[i][47:32], reg_mem[i][31:0]);
    end

    // unmapped offsets
    creg(1'b0, 16'h4004, 32'd0, rdata, err);
    if (!err || rdata !== 32'd0) begin
      $error("unmapped read not refused");
      errors++;
    end
    creg(1'b1, 16'h4080, 32'h1234, rdata, err);
    if (!err) begin
      $error("unmapped write accepted");
      errors++;
    end

    // l field: read back, given on prof_cfg_l, and valid only with l <= m <= 4
    for (int m = 0; m < 8; m++) begin
      for (int l = 0; l < 8; l++) begin
        creg(1'b1, LRC_PAGE, {13'd0, 3'(l), 5'd0, 3'(m), 3'd0, reg_mem[17*LRC_PROFILE][4:0]},
             rdata, err);
        expect_reg(LRC_PAGE, {13'd0, 3'(l), 5'd0, 3'(m), 3'd0, reg_mem[17*LRC_PROFILE][4:0]});
        if (err || prof_cfg_l[3*LRC_PROFILE+:3] !== 3'(l) ||
            prof_cfg_valid[LRC_PROFILE] !== (m <= 4 && l <= m)) begin
          $error("cfg m %0d l %0d: err %0d prof_cfg_l %0d valid %0d", m, l, err,
                 prof_cfg_l[3*LRC_PROFILE+:3], prof_cfg_valid[LRC_PROFILE]);
          errors++;
        end
      end
    end
    creg(1'b1, LRC_PAGE, 32'hFFFF_FFFF, rdata, err);
    expect_reg(LRC_PAGE, 32'h0007_071F);

    // RS(16,4), then LRC(12,2,2) over columns 0 to 11 with columns 12 to 15 left as they were,
    // so the supports must be masked to the shards below k
    creg(1'b1, LRC_PAGE, 32'h0000_0410, rdata, err);
    for (int w = 0; w < 16; w++) creg(1'b1, LRC_PAGE + 16'h40 + 16'(4 * w), RS16_COEF[w], rdata, err);
    @(negedge clk);
    if (prof_support[64*LRC_PROFILE+:64] !== '1 || !prof_cfg_valid[LRC_PROFILE]) begin
      $error("RS(16,4) supports %h valid %0d", prof_support[64*LRC_PROFILE+:64],
             prof_cfg_valid[LRC_PROFILE]);
      errors++;
    end
    creg(1'b1, LRC_PAGE, LRC_CFG, rdata, err);
    for (int r = 0; r < 4; r++) begin
      for (int w = 0; w < 3; w++) begin
        creg(1'b1, LRC_PAGE + 16'h40 + 16'(16 * r + 4 * w), LRC_COEF[3*r+w], rdata, err);
      end
    end
    expect_reg(LRC_PAGE + 16'h4C, RS16_COEF[3]);
    expect_reg(LRC_PAGE, LRC_CFG);
    if (prof_support[64*LRC_PROFILE+:64] !== LRC_SUPPORT || !prof_cfg_valid[LRC_PROFILE] ||
        prof_cfg_l[3*LRC_PROFILE+:3] !== 3'd2) begin
      $error("rewritten LRC(12,2,2) supports %h valid %0d l %0d",
             prof_support[64*LRC_PROFILE+:64], prof_cfg_valid[LRC_PROFILE],
             prof_cfg_l[3*LRC_PROFILE+:3]);
      errors++;
    end

    // a refused write changes no support
    prof_busy = 8'd1 << LRC_PROFILE;
    creg(1'b1, LRC_PAGE + 16'h40, 32'd0, rdata, err);
    refused = err;
    creg(1'b1, LRC_PAGE, 32'h0000_0410, rdata, err);
    refused = refused && err;
    prof_busy = 8'd0;
    @(negedge clk);
    if (!refused || prof_support[64*LRC_PROFILE+:64] !== LRC_SUPPORT) begin
      $error("writes to a busy profile: refused %0d, supports %h", refused,
             prof_support[64*LRC_PROFILE+:64]);
      errors++;
    end

    // profile 3 as the stream expects it
    for (int i = 17 * LRC_PROFILE; i < 17 * LRC_PROFILE + 17; i++) begin
      creg(1'b1, reg_mem[i][47:32], reg_mem[i][31:0], rdata, err);
    end

    // stream, with the decoder busy for the first part
    dec_busy = 1'b1;
    @(posedge clk);
    feed <= 1'b1;
    while (in_index < n_in / 4) begin
      @(posedge clk);
      if (enc_borrow) begin
        $error("bank 1 borrowed while the decoder is busy");
        errors++;
      end
    end
    dec_busy = 1'b0;
    while (out_index < n_out) @(posedge clk);
    repeat (200) @(posedge clk);
    if (enc_par_valid) begin
      $error("parity left over after the last expected word");
      errors++;
    end
    if (in_index != n_in) begin
      $error("only %0d of %0d words taken", in_index, n_in);
      errors++;
    end
    if (!overlap_seen) begin
      $error("no stripe filled one bank while the other drained");
      errors++;
    end

    // supports and l are zero in reset and stay zero after it
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (prof_support !== '0 || prof_cfg_l !== '0 || prof_cfg_valid !== '0) begin
      $error("supports %h l %h valid %b in reset", prof_support, prof_cfg_l, prof_cfg_valid);
      errors++;
    end
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    expect_reg(LRC_PAGE, 32'd0);
    if (prof_support !== '0 || prof_cfg_l !== '0) begin
      $error("supports %h l %h after reset", prof_support, prof_cfg_l);
      errors++;
    end
    $display("prof_support and prof_cfg_l against the registers: %0d cycles off", support_errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule

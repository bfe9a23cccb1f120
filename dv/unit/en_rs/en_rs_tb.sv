// covers: REQ-RS-001 REQ-RS-002 REQ-RS-004 REQ-RS-005 REQ-RS-006 REQ-RS-010 REQ-RS-011 REQ-RS-012 REQ-RS-013 REQ-RS-014 REQ-RS-020 REQ-RS-021 REQ-RS-022
module en_rs_tb;

  localparam int MAX_REGS = 1024;
  localparam int MAX_IN = 200000;
  localparam int MAX_OUT = 200000;
  localparam int WATCHDOG = 2000000;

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
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule

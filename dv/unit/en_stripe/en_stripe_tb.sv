// covers: REQ-STRIPE-030 REQ-STRIPE-031 REQ-STRIPE-032 REQ-STRIPE-033 REQ-STRIPE-034 REQ-GET-023 REQ-STRIPE-001 REQ-STRIPE-002 REQ-STRIPE-003 REQ-STRIPE-004 REQ-STRIPE-005 REQ-STRIPE-006 REQ-STRIPE-007 REQ-STRIPE-010 REQ-STRIPE-011 REQ-STRIPE-012 REQ-STRIPE-013 REQ-STRIPE-020 REQ-STRIPE-021 REQ-STRIPE-022 REQ-RS-001 REQ-RS-002 REQ-IF-080 REQ-STRIPE-035 REQ-STRIPE-036 REQ-STRIPE-037 REQ-ARC-071
module en_stripe_tb;

  localparam int MAX_REGS = 256;
  localparam int MAX_PLANS = 64;
  localparam int MAX_HDL = 1280;
  localparam int MAX_OBJ = 100000;
  localparam int MAX_EXP = 200000;
  localparam int WATCHDOG = 3000000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // stimulus and expectations
  logic [47:0] reg_mem[MAX_REGS];
  logic [195:0] plan_mem[MAX_PLANS];
  logic [67:0] hdl_mem[MAX_HDL];
  logic [299:0] obj_mem[MAX_OBJ];
  logic [319:0] exp_mem[MAX_EXP];
  logic [55:0] cpl_mem[MAX_PLANS];
  logic [63:0] pbytes_mem[MAX_PLANS];
  logic [299:0] mobj_mem[MAX_OBJ];
  logic [7:0] go_mem[MAX_PLANS];
  logic [39:0] result_mem[MAX_PLANS];
  logic [63:0] rec_mem[MAX_PLANS];
  logic [63:0] errline_mem[MAX_PLANS];
  logic [31:0] count_mem[10];
  int n_regs, n_plans, n_hdl, n_obj, n_exp, n_mobj, n_go, n_rec, n_errline, n_cpl;
  int            errors = 0;
  int            cycles = 0;
  int            rate = 80;
  string         build;

  // dut ports
  logic          wplan_valid;
  logic          wplan_ready;
  logic  [195:0] plan_bus;
  logic          whdl_valid;
  logic          whdl_ready;
  logic  [ 67:0] hdl_bus;
  logic          obj_valid;
  logic          obj_ready;
  logic  [299:0] obj_bus;
  logic          mobj_valid;
  logic          mobj_ready;
  logic  [299:0] mobj_bus;
  logic          wr_done_valid   [1:2];
  logic          wr_done_err     [1:2];
  logic          mgo_valid;
  logic          mgo_ready;
  logic  [  3:0] mgo_job;
  logic          mgo_ok;
  logic          mdone_valid;
  logic          mdone_ready;
  logic  [  3:0] mdone_job;
  logic          mdone_ok;
  logic  [ 31:0] mdone_clen;
  logic          wr_cmd_valid    [1:2];
  logic          wr_cmd_ready    [1:2];
  logic  [ 63:0] wr_cmd_addr     [1:2];
  logic  [ 12:0] wr_cmd_len      [1:2];
  logic  [  3:0] wr_cmd_job      [1:2];
  logic          wr_cmd_tagged   [1:2];
  logic          wr_dat_valid    [1:2];
  logic          wr_dat_ready    [1:2];
  logic  [255:0] wr_dat_data     [1:2];
  logic          wr_dat_last     [1:2];
  logic          enc_dat_valid;
  logic          enc_dat_ready;
  logic  [255:0] enc_dat_data;
  logic  [  3:0] enc_dat_col;
  logic  [  8:0] enc_dat_word;
  logic  [  2:0] enc_dat_profile;
  logic  [  2:0] enc_dat_m;
  logic          enc_dat_last;
  logic  [  9:0] enc_dat_words;
  logic          enc_par_valid;
  logic          enc_par_ready;
  logic  [255:0] enc_par_data;
  logic  [  1:0] enc_par_row;
  logic          enc_par_last;
  logic          scpl_valid;
  logic          scpl_ready;
  logic  [ 54:0] scpl_bus;
  logic          enc_busy;
  logic          creg_valid;
  logic          creg_write;
  logic  [ 15:0] creg_addr;
  logic  [ 31:0] creg_wdata;
  logic          creg_done;
  logic  [ 31:0] creg_rdata;
  logic          creg_err;

  en_stripe dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .wplan_valid    (wplan_valid),
      .wplan_ready    (wplan_ready),
      .wplan_job      (plan_bus[3:0]),
      .wplan_k        (plan_bus[8:4]),
      .wplan_m        (plan_bus[11:9]),
      .wplan_l        (plan_bus[193:191]),
      .wplan_profile  (plan_bus[14:12]),
      .wplan_unit     (plan_bus[16:15]),
      .wplan_pool     (plan_bus[20:17]),
      .wplan_tier     (plan_bus[22:21]),
      .wplan_policy   (plan_bus[28:23]),
      .wplan_len      (plan_bus[60:29]),
      .wplan_ctime    (plan_bus[124:61]),
      .wplan_rec      (plan_bus[188:125]),
      .wplan_mig      (plan_bus[189]),
      .wplan_fmt      (plan_bus[190]),
      .whdl_valid     (whdl_valid),
      .whdl_ready     (whdl_ready),
      .whdl_handle    (hdl_bus[63:0]),
      .whdl_last      (hdl_bus[64]),
      .obj_valid      (obj_valid),
      .obj_ready      (obj_ready),
      .obj_data       (obj_bus[255:0]),
      .obj_bytes      (obj_bus[261:256]),
      .obj_last       (obj_bus[262]),
      .obj_job        (obj_bus[298:295]),
      .obj_clen       (obj_bus[294:263]),
      .mobj_valid     (mobj_valid),
      .mobj_ready     (mobj_ready),
      .mobj_data      (mobj_bus[255:0]),
      .mobj_bytes     (mobj_bus[261:256]),
      .mobj_last      (mobj_bus[262]),
      .mobj_job       (mobj_bus[298:295]),
      .mobj_clen      (mobj_bus[294:263]),
      .wr1_cmd_valid  (wr_cmd_valid[1]),
      .wr1_cmd_ready  (wr_cmd_ready[1]),
      .wr1_cmd_addr   (wr_cmd_addr[1]),
      .wr1_cmd_len    (wr_cmd_len[1]),
      .wr1_cmd_job    (wr_cmd_job[1]),
      .wr1_cmd_tagged (wr_cmd_tagged[1]),
      .wr1_dat_valid  (wr_dat_valid[1]),
      .wr1_dat_ready  (wr_dat_ready[1]),
      .wr1_dat_data   (wr_dat_data[1]),
      .wr1_dat_last   (wr_dat_last[1]),
      .wr1_done_valid (wr_done_valid[1]),
      .wr1_done_err   (wr_done_err[1]),
      .wr2_cmd_valid  (wr_cmd_valid[2]),
      .wr2_cmd_ready  (wr_cmd_ready[2]),
      .wr2_cmd_addr   (wr_cmd_addr[2]),
      .wr2_cmd_len    (wr_cmd_len[2]),
      .wr2_cmd_job    (wr_cmd_job[2]),
      .wr2_cmd_tagged (wr_cmd_tagged[2]),
      .wr2_dat_valid  (wr_dat_valid[2]),
      .wr2_dat_ready  (wr_dat_ready[2]),
      .wr2_dat_data   (wr_dat_data[2]),
      .wr2_dat_last   (wr_dat_last[2]),
      .wr2_done_valid (wr_done_valid[2]),
      .wr2_done_err   (wr_done_err[2]),
      .enc_dat_valid  (enc_dat_valid),
      .enc_dat_ready  (enc_dat_ready),
      .enc_dat_data   (enc_dat_data),
      .enc_dat_col    (enc_dat_col),
      .enc_dat_word   (enc_dat_word),
      .enc_dat_profile(enc_dat_profile),
      .enc_dat_m      (enc_dat_m),
      .enc_dat_last   (enc_dat_last),
      .enc_dat_words  (enc_dat_words),
      .enc_par_valid  (enc_par_valid),
      .enc_par_ready  (enc_par_ready),
      .enc_par_data   (enc_par_data),
      .enc_par_row    (enc_par_row),
      .enc_par_last   (enc_par_last),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl_job       (scpl_bus[3:0]),
      .scpl_tier      (scpl_bus[5:4]),
      .scpl_profile   (scpl_bus[8:6]),
      .scpl_unit      (scpl_bus[10:9]),
      .scpl_pool      (scpl_bus[14:11]),
      .scpl_k         (scpl_bus[19:15]),
      .scpl_m         (scpl_bus[22:20]),
      .scpl_clen      (scpl_bus[54:23]),
      .mgo_valid      (mgo_valid),
      .mgo_ready      (mgo_ready),
      .mgo_job        (mgo_job),
      .mgo_ok         (mgo_ok),
      .mdone_valid    (mdone_valid),
      .mdone_ready    (mdone_ready),
      .mdone_job      (mdone_job),
      .mdone_ok       (mdone_ok),
      .mdone_clen     (mdone_clen),
      .enc_busy       (enc_busy)
  );

  en_rs rs (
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
      .prof_cfg_k     (),
      .prof_cfg_m     (),
      .prof_cfg_l     (),
      .prof_cfg_valid (),
      .prof_support   (),
      .dec_busy       (1'b0),
      .enc_busy       (enc_busy),
      .enc_borrow     (),
      .enc_dat_valid  (enc_dat_valid),
      .enc_dat_ready  (enc_dat_ready),
      .enc_dat_data   (enc_dat_data),
      .enc_dat_col    (enc_dat_col),
      .enc_dat_word   (enc_dat_word),
      .enc_dat_profile(enc_dat_profile),
      .enc_dat_m      (enc_dat_m),
      .enc_dat_last   (enc_dat_last),
      .enc_dat_words  (enc_dat_words),
      .enc_par_valid  (enc_par_valid),
      .enc_par_ready  (enc_par_ready),
      .enc_par_data   (enc_par_data),
      .enc_par_row    (enc_par_row),
      .enc_par_last   (enc_par_last),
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
      .dec_par_ready  (1'b0),
      .dec_par_data   (),
      .dec_par_row    (),
      .dec_par_last   (),
      .dec_chk_valid  (),
      .dec_chk_ready  (1'b0),
      .dec_chk_bad    ()
  );

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // plan, handle and object sources
  logic feed = 1'b0;
  int plan_index, hdl_index, obj_index, mobj_index, go_index, mig_taken;

  assign plan_bus = plan_mem[plan_index];
  assign hdl_bus  = hdl_mem[hdl_index];
  assign obj_bus  = obj_mem[obj_index];
  assign mobj_bus = mobj_mem[mobj_index];
  assign mgo_job  = go_mem[go_index][3:0];
  assign mgo_ok   = go_mem[go_index][4];

  // a late go waits until the object is placed and its writes are draining
  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      mobj_valid <= 1'b0;
      mgo_valid  <= 1'b0;
      mobj_index <= 0;
      go_index   <= 0;
      mig_taken  <= 0;
    end else begin
      if (wplan_valid && wplan_ready && plan_bus[189]) mig_taken <= mig_taken + 1;
      if (mobj_valid && mobj_ready) begin
        mobj_index <= mobj_index + 1;
        mobj_valid <= (mobj_index + 1 < n_mobj) && ($urandom % 100 < rate);
      end else if (!mobj_valid) begin
        mobj_valid <= (mobj_index < n_mobj) && ($urandom % 100 < rate);
      end
      if (mgo_valid && mgo_ready) begin
        go_index  <= go_index + 1;
        mgo_valid <= 1'b0;
      end else if (!mgo_valid) begin
        mgo_valid <= go_index < mig_taken && ($urandom % 100 < rate / 4) &&
            (!go_mem[go_index][5] || dut.state == 3'd6);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !feed) begin
      wplan_valid <= 1'b0;
      whdl_valid  <= 1'b0;
      obj_valid   <= 1'b0;
      plan_index  <= 0;
      hdl_index   <= 0;
      obj_index   <= 0;
    end else begin
      if (wplan_valid && wplan_ready) begin
        plan_index  <= plan_index + 1;
        wplan_valid <= (plan_index + 1 < n_plans) && ($urandom % 100 < rate);
      end else if (!wplan_valid) begin
        wplan_valid <= (plan_index < n_plans) && ($urandom % 100 < rate);
      end
      if (whdl_valid && whdl_ready) begin
        hdl_index  <= hdl_index + 1;
        whdl_valid <= (hdl_index + 1 < n_hdl) && ($urandom % 100 < rate);
      end else if (!whdl_valid) begin
        whdl_valid <= (hdl_index < n_hdl) && ($urandom % 100 < rate);
      end
      if (obj_valid && obj_ready) begin
        obj_index <= obj_index + 1;
        obj_valid <= (obj_index + 1 < n_obj) && ($urandom % 100 < rate);
      end else if (!obj_valid) begin
        obj_valid <= (obj_index < n_obj) && ($urandom % 100 < rate);
      end
    end
  end

  // dma write clients: commands first, then their words
  logic   [255:0] mem         [longint];
  longint         written = 0;
  int             cur_job;

  typedef struct {
    longint addr;
    int     len;
    int     job;
  } cmd_t;

  cmd_t   cmd_queue[1:2] [$];
  longint dat_addr [1:2];
  int     dat_left [1:2];

  // completions in command order, after a random latency, with err on the chosen lines
  typedef struct {
    int due;
    bit err;
  } done_t;

  done_t done_queue    [1:2] [$];
  int    open_cmds     [1:2];

  // with +stall=N write client 1 pauses its data for 200 to 800 cycles, starting with a chance of
  // N in 1000 each cycle, so that a record can find the data queue full
  int    stall = 0;
  int    pause_left    [1:2] = '{0, 0};
  bit    err_line  [longint];

  for (genvar c = 1; c <= 2; c++) begin : g_client
    always @(posedge clk) begin
      if (!rst_n) begin
        wr_cmd_ready[c] <= 1'b0;
        wr_dat_ready[c] <= 1'b0;
        dat_left[c] = 0;
      end else begin
        if (wr_cmd_valid[c] && wr_cmd_ready[c]) begin
          if (wr_cmd_len[c] == 0 || wr_cmd_len[c] > 1024 || wr_cmd_len[c] % 64 != 0 ||
              wr_cmd_addr[c] % 64 != 0 || !wr_cmd_tagged[c]) begin
            $error("client %0d: bad command addr %h len %0d tagged %0d", c, wr_cmd_addr[c],
                   wr_cmd_len[c], wr_cmd_tagged[c]);
            errors++;
          end
          cmd_queue[c].push_back('{wr_cmd_addr[c], wr_cmd_len[c], wr_cmd_job[c]});
        end
        if (wr_dat_valid[c] && wr_dat_ready[c]) begin
          if (dat_left[c] == 0) begin
            dat_addr[c] = cmd_queue[c][0].addr;
            dat_left[c] = cmd_queue[c][0].len / 32;
          end
          if (mem.exists(dat_addr[c] >> 5)) begin
            $error("client %0d: %h written twice", c, dat_addr[c]);
            errors++;
          end
          mem[dat_addr[c]>>5] = wr_dat_data[c];
          written++;
          dat_addr[c] += 32;
          dat_left[c]--;
          if (wr_dat_last[c] != (dat_left[c] == 0)) begin
            $error("client %0d: last %0d with %0d words left", c, wr_dat_last[c], dat_left[c]);
            errors++;
          end
          if (dat_left[c] == 0) begin
            done_queue[c].push_back('{cycles + $urandom_range(40),
                                    err_line.exists(cmd_queue[c][0].addr)});
            void'(cmd_queue[c].pop_front());
          end
        end
        if (pause_left[c] > 0) pause_left[c]--;
        else if (c == 1 && stall != 0 && $urandom % 1000 < stall) pause_left[c] = 200 + $urandom % 600;
        wr_cmd_ready[c] <= $urandom % 100 < rate;
        wr_dat_ready[c] <= cmd_queue[c].size() > 0 && pause_left[c] == 0 && $urandom % 100 < rate;
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        wr_done_valid[c] <= 1'b0;
        wr_done_err[c]   <= 1'b0;
        open_cmds[c] = 0;
      end else begin
        if (wr_cmd_valid[c] && wr_cmd_ready[c]) open_cmds[c]++;
        if (wr_done_valid[c]) open_cmds[c]--;
        wr_done_valid[c] <= 1'b0;
        if (done_queue[c].size() != 0 && done_queue[c][0].due <= cycles) begin
          wr_done_valid[c] <= 1'b1;
          wr_done_err[c]   <= done_queue[c][0].err;
          void'(done_queue[c].pop_front());
        end
      end
    end
  end

  // completions of PUT objects on scpl, of MIGRATE objects on mdone
  int cpl_index;
  int result_index;
  int go_taken_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      scpl_ready   <= 1'b0;
      mdone_ready  <= 1'b0;
      cpl_index    <= 0;
      result_index <= 0;
    end else begin
      scpl_ready  <= $urandom % 100 < rate;
      mdone_ready <= $urandom % 100 < rate;
      if (scpl_valid && scpl_ready) begin
        if (scpl_bus !== cpl_mem[cpl_index]) begin
          $error("completion %0d: got %h, expected %h", cpl_index, scpl_bus, cpl_mem[cpl_index]);
          errors++;
        end
        cpl_index <= cpl_index + 1;
      end
      if (mdone_valid && mdone_ready) begin
        if ({mdone_ok, mdone_job} !== result_mem[result_index][4:0]) begin
          $error("migrate result %0d: job %0d ok %0d, expected job %0d ok %0d", result_index,
                 mdone_job, mdone_ok, result_mem[result_index][3:0], result_mem[result_index][4]);
          errors++;
        end
        if (mdone_ok && mdone_clen !== result_mem[result_index][39:8]) begin
          $error("migrate result %0d: clen %0d, expected %0d", result_index, mdone_clen,
                 result_mem[result_index][39:8]);
          errors++;
        end
        if (mdone_ok && (open_cmds[1] != 0 || open_cmds[2] != 0)) begin
          $error("migrate result %0d: ok with %0d and %0d writes open", result_index, open_cmds[1],
                 open_cmds[2]);
          errors++;
        end
        result_index <= result_index + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) go_taken_ok <= 0;
    else if (mgo_valid && mgo_ready) go_taken_ok <= mgo_ok ? go_index + 1 : -1;
  end

  // data commands of one object carry its job
  always @(posedge clk) begin
    for (int c = 1; c <= 2; c++) begin
      if (rst_n && wr_cmd_valid[c] && wr_cmd_ready[c] && wr_cmd_job[c] !== dut.plan_job) begin
        $error("client %0d command for job %0d during job %0d", c, wr_cmd_job[c], dut.plan_job);
        errors++;
      end
    end
  end

  // every parity command of an object is accepted before its record command
  longint parity_accepted = 0;
  int     record_index = 0;

  always @(posedge clk) begin
    if (rst_n && wr_cmd_valid[2] && wr_cmd_ready[2]) parity_accepted += wr_cmd_len[2];
    if (rst_n && wr_cmd_valid[1] && wr_cmd_ready[1] &&
        wr_cmd_addr[1] == rec_mem[record_index]) begin
      if (parity_accepted != pbytes_mem[record_index]) begin
        $error("record %0d: %0d parity bytes commanded, %0d expected", record_index,
               parity_accepted, pbytes_mem[record_index]);
        errors++;
      end
      // a migrate record follows its go and the completion of every earlier write
      if (dut.plan_mig && (go_taken_ok != go_index || open_cmds[1] != 0 || open_cmds[2] != 0)) begin
        $error("migrate record %0d: go %0d of %0d, %0d and %0d writes open", record_index,
               go_taken_ok, go_index, open_cmds[1], open_cmds[2]);
        errors++;
      end
      record_index++;
    end
  end

  task automatic creg_write_word(input logic [15:0] addr, input logic [31:0] wdata);
    @(negedge clk);
    creg_valid = 1'b1;
    creg_write = 1'b1;
    creg_addr  = addr;
    creg_wdata = wdata;
    @(negedge clk);
    creg_valid = 1'b0;
    while (!creg_done) @(negedge clk);
    if (creg_err) begin
      $error("profile write %h refused", addr);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("build=%s", build)) $fatal(1, "missing +build=");
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("stall=%d", stall));
    $readmemh({build, "/st_count.hex"}, count_mem);
    n_regs    = count_mem[0];
    n_plans   = count_mem[1];
    n_hdl     = count_mem[2];
    n_obj     = count_mem[3];
    n_exp     = count_mem[4];
    n_mobj    = count_mem[5];
    n_go      = count_mem[6];
    n_rec     = count_mem[7];
    n_errline = count_mem[8];
    n_cpl     = count_mem[9];
    $readmemh({build, "/st_regs.hex"}, reg_mem);
    $readmemh({build, "/st_plan.hex"}, plan_mem);
    $readmemh({build, "/st_hdl.hex"}, hdl_mem);
    $readmemh({build, "/st_obj.hex"}, obj_mem);
    $readmemh({build, "/st_exp.hex"}, exp_mem);
    $readmemh({build, "/st_cpl.hex"}, cpl_mem);
    $readmemh({build, "/st_pbytes.hex"}, pbytes_mem);
    $readmemh({build, "/st_mobj.hex"}, mobj_mem);
    $readmemh({build, "/st_go.hex"}, go_mem);
    $readmemh({build, "/st_result.hex"}, result_mem);
    if (n_rec != 0) $readmemh({build, "/st_rec.hex"}, rec_mem);
    $readmemh({build, "/st_errline.hex"}, errline_mem);

    // a file that is short or has a line that does not parse leaves words unknown
    for (int i = 0; i < 10; i++)
    if ($isunknown(count_mem[i])) $fatal(1, "%s/st_count.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_regs; i++)
    if ($isunknown(reg_mem[i])) $fatal(1, "%s/st_regs.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_plans; i++)
    if ($isunknown(plan_mem[i])) $fatal(1, "%s/st_plan.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_hdl; i++)
    if ($isunknown(hdl_mem[i])) $fatal(1, "%s/st_hdl.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_obj; i++)
    if ($isunknown(obj_mem[i])) $fatal(1, "%s/st_obj.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_exp; i++)
    if ($isunknown(exp_mem[i])) $fatal(1, "%s/st_exp.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_cpl; i++)
    if ($isunknown(cpl_mem[i])) $fatal(1, "%s/st_cpl.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_mobj; i++)
    if ($isunknown(mobj_mem[i])) $fatal(1, "%s/st_mobj.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_go; i++)
    if ($isunknown(go_mem[i])) $fatal(1, "%s/st_go.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_rec; i++)
    if ($isunknown(rec_mem[i])) $fatal(1, "%s/st_rec.hex: word %0d missing or unparsed", build, i);
    for (int i = 0; i < n_errline; i++)
    if ($isunknown(errline_mem[i])) $fatal(1, "%s/st_errline.hex: word %0d missing or unparsed", build, i);
    if (n_exp == 0 || n_cpl == 0) $fatal(1, "%s: no expected shards or completions", build);
    for (int i = 0; i < n_errline; i++) err_line[errline_mem[i]] = 1'b1;

    rst_n      = 1'b0;
    creg_valid = 1'b0;
    creg_write = 1'b0;
    creg_addr  = 16'd0;
    creg_wdata = 32'd0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int i = 0; i < n_regs; i++) creg_write_word(reg_mem[i][47:32], reg_mem[i][31:0]);

    @(posedge clk);
    feed <= 1'b1;
    while (cpl_index < n_cpl || result_index < n_go) @(posedge clk);
    while (cmd_queue[1].size() != 0 || cmd_queue[2].size() != 0 || wr_cmd_valid[1] ||
           wr_cmd_valid[2] || done_queue[1].size() != 0 || done_queue[2].size() != 0)
    @(posedge clk);
    repeat (50) @(posedge clk);

    // every expected word written, nothing else
    for (int i = 0; i < n_exp; i++) begin
      automatic longint addr = exp_mem[i][63:0];
      if (!mem.exists(addr >> 5)) begin
        $error("%h not written", addr);
        errors++;
      end else if (mem[addr>>5] !== exp_mem[i][319:64]) begin
        $error("%h: got %h, expected %h", addr, mem[addr>>5], exp_mem[i][319:64]);
        errors++;
      end
      if (errors > 20) break;
    end
    if (record_index != n_rec) begin
      $error("%0d record commands seen, %0d expected", record_index, n_rec);
      errors++;
    end
    if (cpl_index + result_index != n_plans || go_index != n_go) begin
      $error("%0d completions, %0d migrate results, %0d goes for %0d objects", cpl_index,
             result_index, go_index, n_plans);
      errors++;
    end
    if (written != n_exp) begin
      $error("%0d words written, %0d expected", written, n_exp);
      errors++;
    end
    $display("%0d objects (%0d migrate, %0d records), %0d words written in %0d cycles", n_plans,
             n_go, n_rec, written, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule

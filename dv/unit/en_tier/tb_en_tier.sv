// covers: REQ-TIER-001 REQ-TIER-050 REQ-TIER-051 REQ-TIER-052 REQ-TIER-053 REQ-TIER-054 REQ-TIER-055 REQ-GET-020 REQ-GET-022 REQ-TIER-002 REQ-TIER-003 REQ-TIER-004 REQ-TIER-010 REQ-TIER-011 REQ-TIER-012 REQ-TIER-013 REQ-TIER-014 REQ-TIER-015 REQ-TIER-016 REQ-TIER-017 REQ-TIER-018 REQ-TIER-030 REQ-TIER-031 REQ-TIER-032 REQ-TIER-033 REQ-TIER-034 REQ-TIER-035 REQ-TIER-036 REQ-TIER-037 REQ-TIER-038 REQ-TIER-039 REQ-TIER-061 REQ-TIER-062 REQ-TIER-040 REQ-TIER-041 REQ-CALL-013 REQ-IF-052 REQ-IF-011 REQ-IF-012 REQ-IF-020 REQ-IF-021 REQ-IF-040 REQ-IF-050 REQ-IF-081 REQ-TIER-056 REQ-TIER-057 REQ-TIER-058 REQ-TIER-059 REQ-TIER-060 REQ-ARC-073
module tb_en_tier;

  `include "en_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam int DMA_LATENCY_DEFAULT = 24;
  localparam int CREDITS = 4;

  // register offsets
  localparam bit [15:0] A_CLK_LO = 16'h0010;
  localparam bit [15:0] A_CLK_HI = 16'h0014;
  localparam bit [15:0] A_CLK_INC = 16'h0018;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  // assert reset before the first edge so the asynchronous reset acts at once
  initial #1 rst_n = 1'b0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test ran over %0d cycles", WATCHDOG);
  end

  // dut ports
  logic treg_valid, treg_write, treg_done, treg_err;
  logic [15:0] treg_addr;
  logic [31:0] treg_wdata, treg_rdata;
  logic adm_valid, adm_ready;
  logic [3:0] adm_job;
  logic [5:0] adm_queue, adm_policy;
  logic [31:0] adm_len;
  logic [63:0] adm_ctime, adm_sgl, adm_rec;
  logic [15:0] adm_sglcnt;
  logic madm_valid, madm_ready;
  logic [3:0] madm_job;
  logic [5:0] madm_policy;
  logic [31:0] madm_len, madm_clen;
  logic [63:0] madm_ctime, madm_rec;
  logic [1:0] madm_tier;
  logic madm_fmt;
  logic mres_valid, mres_ready;
  logic [3:0] mres_job;
  logic [7:0] mres_status;
  logic [1:0] mres_tier, mres_unit;
  logic [2:0] mres_profile, mres_m;
  logic [3:0] mres_pool;
  logic [4:0] mres_k;
  logic wplan_mig, wplan_fmt, mres_fmt;
  logic tcpl_valid, tcpl_ready;
  logic [3:0] tcpl_job;
  logic [7:0] tcpl_status;
  logic splan_valid, splan_ready;
  logic [ 3:0] splan_job;
  logic [31:0] splan_len;
  logic [63:0] splan_sgl;
  logic [15:0] splan_sglcnt;
  logic wplan_valid, wplan_ready;
  logic [3:0] wplan_job;
  logic [4:0] wplan_k;
  logic [2:0] wplan_m, wplan_l, wplan_profile;
  logic [1:0] wplan_unit, wplan_tier;
  logic [ 3:0] wplan_pool;
  logic [ 5:0] wplan_policy;
  logic [31:0] wplan_len;
  logic [63:0] wplan_ctime, wplan_rec;
  logic whdl_valid, whdl_ready, whdl_last;
  logic [63:0] whdl_handle;
  logic jrel_valid, jrel_abort;
  logic [ 3:0] jrel_job;
  logic [ 7:0] prof_busy;
  logic [39:0] prof_cfg_k;
  logic [23:0] prof_cfg_m;
  logic [23:0] prof_cfg_l;
  logic [ 7:0] prof_cfg_valid;
  logic rd_cmd_valid, rd_cmd_ready, rd_cmd_tagged, rd_cmd_eop;
  logic [63:0] rd_cmd_addr;
  logic [23:0] rd_cmd_len;
  logic [ 3:0] rd_cmd_job;
  logic rd_dat_valid, rd_dat_eop, rd_dat_err, rd_credit;
  logic [511:0] rd_dat_data;
  logic [  6:0] rd_dat_bytes;

  en_tier u_dut (.*);

  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // ---------------------------------------------------------------- stimulus knobs
  int dma_latency = DMA_LATENCY_DEFAULT;
  // reads answer in order, each dma_latency plus up to latency_spread cycles after the command
  int latency_spread = 0;
  int ready_percent = 100;
  bit hold_whdl = 0;
  longint unsigned err_lo = 0;
  longint unsigned err_hi = 0;
  int rd_cmds = 0;

  // ---------------------------------------------------------------- register tasks
  task automatic reg_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                            output bit [31:0] rdata, output bit err);
    treg_valid <= 1'b1;
    treg_write <= write;
    treg_addr  <= addr;
    treg_wdata <= wdata;
    @(posedge clk);
    treg_valid <= 1'b0;
    do @(posedge clk); while (!treg_done);
    if ($isunknown({treg_rdata, treg_err}))
      fail($sformatf("register 0x%04h answered unknown data", addr));
    rdata = treg_rdata;
    err   = treg_err;
  endtask

  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data, input bit expect_err = 0);
    bit [31:0] rdata;
    bit err;
    reg_access(1'b1, addr, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write 0x%04h: err %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_read(input bit [15:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    reg_access(1'b0, addr, 32'd0, data, err);
    if (err !== expect_err)
      fail($sformatf("read 0x%04h: err %0d, expected %0d", addr, err, expect_err));
  endtask

  function automatic bit [15:0] pol_addr(int p, int off);
    return 16'h2000 + 16'(p * 64 + off);
  endfunction

  function automatic bit [15:0] pool_addr(int f, int off);
    return 16'h3000 + 16'(f * 64 + off);
  endfunction

  // ---------------------------------------------------------------- policies and profiles (model side)
  typedef struct {
    bit [63:0] thr[4];
    bit [3:0]  pool[4];
    bit [2:0]  prof[4];
    bit [1:0]  unit[4];
    bit        fmt[4];
    bit [31:0] small_len;
    bit [2:0]  repl;
    bit        valid;
  } policy_t;

  policy_t pol[64];
  int cfg_k[8];
  int cfg_m[8];
  int cfg_l[8];
  longint unsigned bufsize[16];
  bit pool_enabled[16];
  bit pool_failed[16];

  function automatic bit [31:0] tier_word(policy_t v, int i);
    return {19'd0, v.fmt[i], 2'd0, v.unit[i], 1'b0, v.prof[i], v.pool[i]};
  endfunction

  task automatic set_policy(int p, policy_t v);
    pol[p] = v;
    for (int i = 0; i < 4; i++) begin
      reg_write(pol_addr(p, 8 * i), v.thr[i][31:0]);
      reg_write(pol_addr(p, 8 * i + 4), v.thr[i][63:32]);
      reg_write(pol_addr(p, 32 + 4 * i), tier_word(v, i));
    end
    reg_write(pol_addr(p, 6'h30), v.small_len);
    reg_write(pol_addr(p, 6'h34), {29'd0, v.repl});
    reg_write(pol_addr(p, 6'h38), {31'd0, v.valid});
  endtask

  task automatic set_profile(int c, int k, int m, int l = 0);
    cfg_k[c] = k;
    cfg_m[c] = m;
    cfg_l[c] = l;
    prof_cfg_k[c*5+:5] = 5'(k);
    prof_cfg_m[c*3+:3] = 3'(m);
    prof_cfg_l[c*3+:3] = 3'(l);
    prof_cfg_valid[c] = (k >= 1 && k <= 16 && m <= 4 && l <= m);
  endtask

  // ---------------------------------------------------------------- free rings in host memory
  bit [63:0] mem[longint unsigned];
  longint unsigned ring_base[16];
  int ring_log[16];
  int ring_prod[16];
  longint unsigned serial = 1;
  // owner of a handle: -1 free in the block or its ring, -2 software, job otherwise
  int owner[longint unsigned];
  int handle_pool[longint unsigned];

  task automatic setup_pool(int f, int log2, longint unsigned bsize);
    ring_base[f] = 64'h0000_0100_0000_0000 + 64'(f) * 64'h100_0000;
    ring_log[f]  = log2;
    ring_prod[f] = 0;
    bufsize[f]   = bsize;
    reg_write(pool_addr(f, 6'h1C), 32'd0);
    reg_write(pool_addr(f, 6'h00), ring_base[f][31:0]);
    reg_write(pool_addr(f, 6'h04), ring_base[f][63:32]);
    reg_write(pool_addr(f, 6'h08), 32'(log2));
    reg_write(pool_addr(f, 6'h14), 32'(bsize));
    reg_write(pool_addr(f, 6'h1C), 32'd1);
    pool_enabled[f] = 1;
    pool_failed[f]  = 0;
  endtask

  task automatic supply(int f, int count);
    for (int i = 0; i < count; i++) begin
      longint unsigned h = (64'(f + 1) << 44) | (64'(serial) << 12);
      serial++;
      mem[ring_base[f]+64'(ring_prod[f])*8] = h;
      owner[h] = -1;
      handle_pool[h] = f;
      ring_prod[f] = (ring_prod[f] + 1) % (1 << ring_log[f]);
    end
    reg_write(pool_addr(f, 6'h0C), 32'(ring_prod[f]));
  endtask

  function automatic int ring_count(int f, int cons);
    return (ring_prod[f] - cons + (1 << ring_log[f])) % (1 << ring_log[f]);
  endfunction

  // ---------------------------------------------------------------- behavioural dma read client 1
  typedef struct {
    longint unsigned addr;
    int len;
    longint unsigned due;
  } rd_t;
  rd_t rd_q[$];
  int credits = CREDITS;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      credits = CREDITS;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) begin
        rd_t c;
        c.addr = rd_cmd_addr;
        c.len  = rd_cmd_len;
        c.due  = cycle + 64'(dma_latency) + 64'($urandom_range(latency_spread));
        rd_q.push_back(c);
        rd_cmds++;
        if (rd_cmd_len == 0 || rd_cmd_len > 64 || rd_cmd_addr[2:0] != 0 || !rd_cmd_eop || rd_cmd_tagged)
          fail($sformatf("dma: bad refill command addr 0x%h len %0d", rd_cmd_addr, rd_cmd_len));
      end
      if (rd_credit) credits++;
    end
  end

  always @(posedge clk) begin
    rd_cmd_ready <= rst_n && ($urandom_range(99) < ready_percent);
    rd_dat_valid <= 1'b0;
    rd_dat_err   <= 1'b0;
    if (rst_n && rd_q.size() != 0 && rd_q[0].due <= cycle && credits > 0) begin
      automatic rd_t c = rd_q.pop_front();
      automatic bit [511:0] data = '0;
      automatic bit err = (c.addr >= err_lo && c.addr < err_hi);
      for (int i = 0; i < c.len / 8; i++) begin
        automatic longint unsigned a = c.addr + 64'(i) * 8;
        data[i*64+:64] = mem.exists(a) ? mem[a] : 64'hDEAD_0000_0000_0000 | a;
      end
      credits--;
      rd_dat_valid <= 1'b1;
      rd_dat_data  <= err ? '0 : data;
      rd_dat_bytes <= 7'(c.len);
      rd_dat_eop   <= 1'b1;
      rd_dat_err   <= err;
    end
  end

  // ---------------------------------------------------------------- plan and handle collection
  typedef struct {
    bit [3:0]  job;
    bit [4:0]  k;
    bit [2:0]  m;
    bit [2:0]  l;
    bit [2:0]  profile;
    bit [1:0]  unit;
    bit [3:0]  pool;
    bit [1:0]  tier;
    bit [5:0]  policy;
    bit [31:0] len;
    bit [63:0] ctime;
    bit [63:0] rec;
    bit        mig;
    bit        fmt;
  } plan_t;

  typedef struct {
    bit [3:0]  job;
    bit [31:0] len;
    bit [63:0] sgl;
    bit [15:0] sglcnt;
  } splan_t;

  typedef bit [63:0] hlist_t[$];

  plan_t wplans[$];
  splan_t splans[$];
  hlist_t hlists[$];
  bit [63:0] hcur[$];
  int tcpl_jobs[$];
  int tcpl_stats[$];
  int live_jobs[int];

  typedef struct {
    int job;
    int status;
    int tier;
    int profile;
    int unit;
    int pool;
    int k;
    int m;
    int fmt;
  } mres_t;
  mres_t mresults[$];

  always @(posedge clk) begin
    tcpl_ready  <= ($urandom_range(99) < ready_percent);
    mres_ready  <= ($urandom_range(99) < ready_percent);
    splan_ready <= ($urandom_range(99) < ready_percent);
    wplan_ready <= ($urandom_range(99) < ready_percent);
    whdl_ready  <= !hold_whdl && ($urandom_range(99) < ready_percent);
    if (rst_n) begin
      if (tcpl_valid && tcpl_ready) begin
        tcpl_jobs.push_back(tcpl_job);
        tcpl_stats.push_back(tcpl_status);
      end
      if (mres_valid && mres_ready) begin
        mres_t r;
        r.job = mres_job;
        r.status = mres_status;
        r.tier = mres_tier;
        r.profile = mres_profile;
        r.unit = mres_unit;
        r.pool = mres_pool;
        r.k = mres_k;
        r.m = mres_m;
        r.fmt = mres_fmt;
        mresults.push_back(r);
      end
      if (splan_valid && splan_ready) begin
        splan_t s;
        s.job = splan_job;
        s.len = splan_len;
        s.sgl = splan_sgl;
        s.sglcnt = splan_sglcnt;
        splans.push_back(s);
      end
      if (wplan_valid && wplan_ready) begin
        plan_t w;
        w.job = wplan_job;
        w.k = wplan_k;
        w.m = wplan_m;
        w.l = wplan_l;
        w.profile = wplan_profile;
        w.unit = wplan_unit;
        w.pool = wplan_pool;
        w.tier = wplan_tier;
        w.policy = wplan_policy;
        w.len = wplan_len;
        w.ctime = wplan_ctime;
        w.rec = wplan_rec;
        w.mig = wplan_mig;
        w.fmt = wplan_fmt;
        wplans.push_back(w);
      end
      if (whdl_valid && whdl_ready) begin
        hcur.push_back(whdl_handle);
        if (whdl_last) begin
          hlists.push_back(hcur);
          hcur = {};
        end
      end
    end
  end

  // ---------------------------------------------------------------- reference model
  typedef struct {
    int status;
    int tier;
    int profile;
    int unit;
    int pool;
    int k;
    int m;
    int l;
    int fmt;
  } expect_t;

  function automatic longint unsigned worst_size(longint unsigned len);
    return len + 8 * ((len + 65535) / 65536);
  endfunction

  function automatic longint unsigned fit_limit(longint unsigned bsize, int unit, int k);
    longint unsigned u = 64'd4096 << unit;
    return (bsize / u) * 64'(k) * u + ((bsize % u) / 64) * 64;
  endfunction

  // buffers: store plus ring as the test knows them, -1 when not tracked
  function automatic expect_t model(int p, longint unsigned now, longint unsigned ctime,
                                    longint unsigned len, int buffers);
    expect_t e;
    policy_t v = pol[p];
    longint unsigned age = (ctime > now) ? 0 : now - ctime;
    bit is_small;
    bit pvalid;
    e.tier = 0;
    for (int i = 0; i < 4; i++) if (age >= v.thr[i]) e.tier = i;
    is_small = (len < v.small_len);
    e.pool = v.pool[e.tier];
    e.unit = v.unit[e.tier];
    e.fmt = v.fmt[e.tier];
    e.profile = is_small ? v.repl : v.prof[e.tier];
    e.k = cfg_k[e.profile];
    e.m = cfg_m[e.profile];
    e.l = cfg_l[e.profile];
    pvalid = (e.k >= 1 && e.k <= 16 && e.m <= 4 && e.l <= e.m);
    if (!v.valid || e.unit == 3 || !pvalid || (is_small && e.k != 1)) e.status = EN_ST_INVALID;
    else if (worst_size(len) > fit_limit(bufsize[e.pool], e.unit, e.k)) e.status = EN_ST_TOO_LARGE;
    else if (!pool_enabled[e.pool] || pool_failed[e.pool]) e.status = EN_ST_POOL_ERROR;
    else if (buffers >= 0 && buffers < e.k + e.m) e.status = EN_ST_NO_BUFFER;
    else e.status = EN_ST_OK;
    return e;
  endfunction

  // a MIGRATE: unchanged tier first, then the PUT checks with clen in place of the worst case
  function automatic expect_t model_mig(int p, longint unsigned now, longint unsigned ctime,
                                        longint unsigned len, longint unsigned clen, int old_tier,
                                        int buffers, bit archive = 0);
    expect_t e = model(p, now, ctime, len, buffers);
    policy_t v = pol[p];
    bit is_small = (len < v.small_len);
    bit pvalid = (e.k >= 1 && e.k <= 16 && e.m <= 4 && e.l <= e.m);
    if (e.tier == old_tier) e.status = EN_ST_UNCHANGED;
    else if (!v.valid || e.unit == 3 || !pvalid || (is_small && e.k != 1)) e.status = EN_ST_INVALID;
    else if ((archive ? worst_size(len) : clen) > fit_limit(bufsize[e.pool], e.unit, e.k))
      e.status = EN_ST_TOO_LARGE;
    else if (!pool_enabled[e.pool] || pool_failed[e.pool]) e.status = EN_ST_POOL_ERROR;
    else if (buffers >= 0 && buffers < e.k + e.m) e.status = EN_ST_NO_BUFFER;
    else e.status = EN_ST_OK;
    return e;
  endfunction

  // ---------------------------------------------------------------- admission driver
  int checks = 0;
  longint unsigned now_value = 0;
  int wait_cycles = 0;

  always @(posedge clk) if (rst_n && u_dut.u_adm.adm_state == 3'd2) wait_cycles++;

  task automatic admit(input int job, input int p, input longint unsigned len,
                       input longint unsigned ctime, input expect_t e, output hlist_t got);
    int ntcpl = tcpl_jobs.size();
    int nplan = wplans.size();
    int nlist = hlists.size();
    int nsplan = splans.size();
    got = {};
    adm_valid <= 1'b1;
    adm_job <= 4'(job);
    adm_queue <= 6'(job + 3);
    adm_len <= 32'(len);
    adm_ctime <= ctime;
    adm_policy <= 6'(p);
    adm_sgl <= 64'h7000_0000 + 64'(job) * 64'h100;
    adm_sglcnt <= 16'(job + 1);
    adm_rec <= 64'h9000_0000 + 64'(job) * 64'h140;
    do @(posedge clk); while (!adm_ready);
    adm_valid <= 1'b0;
    if (e.status != EN_ST_OK) begin
      while (tcpl_jobs.size() == ntcpl) @(posedge clk);
      checks++;
      if (tcpl_jobs[ntcpl] != job || tcpl_stats[ntcpl] != e.status)
        fail($sformatf(
             "job %0d: tcpl job %0d status %0d, expected status %0d",
             job,
             tcpl_jobs[ntcpl],
             tcpl_stats[ntcpl],
             e.status
             ));
      if (wplans.size() != nplan) fail($sformatf("job %0d: plan sent for a failed admission", job));
    end else begin
      while (wplans.size() == nplan || splans.size() == nsplan || hlists.size() == nlist)
      @(posedge clk);
      begin
        plan_t  w = wplans[nplan];
        splan_t s = splans[nsplan];
        checks++;
        if (tcpl_jobs.size() != ntcpl) fail($sformatf("job %0d: tcpl for an admitted job", job));
        if (w.job != job || w.tier != e.tier || w.profile != e.profile || w.unit != e.unit ||
            w.pool != e.pool || w.k != e.k || w.m != e.m || w.l != e.l || w.policy != p || w.len != 32'(len) ||
            w.ctime != ctime || w.rec != 64'h9000_0000 + 64'(job) * 64'h140 || w.fmt != e.fmt)
          fail($sformatf(
               "job %0d: plan tier %0d prof %0d unit %0d pool %0d k %0d m %0d l %0d, expected %0d %0d %0d %0d %0d %0d %0d",
               job,
               w.tier,
               w.profile,
               w.unit,
               w.pool,
               w.k,
               w.m,
               w.l,
               e.tier,
               e.profile,
               e.unit,
               e.pool,
               e.k,
               e.m,
               e.l
               ));
        if (s.job != job || s.len != 32'(len) || s.sgl != 64'h7000_0000 + 64'(job) * 64'h100 ||
            s.sglcnt != 16'(job + 1))
          fail($sformatf("job %0d: source plan fields differ", job));
        got = hlists[nlist];
        if (got.size() != e.k + e.m)
          fail($sformatf("job %0d: %0d handles, expected %0d", job, got.size(), e.k + e.m));
        foreach (got[i]) begin
          longint unsigned h = got[i];
          if (!owner.exists(h))
            fail($sformatf("job %0d: handle 0x%h never placed in a ring", job, h));
          else if (owner[h] != -1)
            fail($sformatf("job %0d: handle 0x%h owned by %0d", job, h, owner[h]));
          else if (handle_pool[h] != e.pool)
            fail($sformatf("job %0d: handle 0x%h of pool %0d", job, h, handle_pool[h]));
          owner[h] = job;
        end
        live_jobs[job] = e.pool;
      end
    end
  endtask

  function automatic bit [63:0] aux_of(int job);
    return 64'hA000_0000 + 64'(job) * 64'h140;
  endfunction

  task automatic drive_madm_fields(input int job, input int p, input longint unsigned len,
                                   input longint unsigned ctime, input longint unsigned clen,
                                   input int old_tier, input bit archive = 0);
    madm_valid <= 1'b1;
    madm_fmt <= archive;
    madm_job <= 4'(job);
    madm_policy <= 6'(p);
    madm_len <= 32'(len);
    madm_ctime <= ctime;
    madm_clen <= 32'(clen);
    madm_tier <= 2'(old_tier);
    madm_rec <= aux_of(job);
  endtask

  task automatic drive_madm(input int job, input int p, input longint unsigned len,
                            input longint unsigned ctime, input longint unsigned clen,
                            input int old_tier, input bit archive = 0);
    drive_madm_fields(job, p, len, ctime, clen, old_tier, archive);
    do @(posedge clk); while (!madm_ready);
    madm_valid <= 1'b0;
  endtask

  // check the answer to a MIGRATE whose mres is number nres, plan number nplan
  task automatic check_mig(input int job, input expect_t e, input int nres, input int nplan,
                           input int nlist, output hlist_t got);
    got = {};
    while (mresults.size() == nres) @(posedge clk);
    checks++;
    if (mresults[nres].job != job || mresults[nres].status != e.status)
      fail($sformatf(
           "migrate job %0d: mres job %0d status %0d, expected status %0d",
           job,
           mresults[nres].job,
           mresults[nres].status,
           e.status
           ));
    if (e.status != EN_ST_OK) begin
      repeat (4) @(posedge clk);
      if (wplans.size() != nplan || hlists.size() != nlist || hcur.size() != 0)
        fail($sformatf("migrate job %0d: plan or handles sent with status %0d", job, e.status));
      return;
    end
    while (wplans.size() == nplan || hlists.size() == nlist) @(posedge clk);
    begin
      mres_t r = mresults[nres];
      plan_t w = wplans[nplan];
      if (r.tier != e.tier || r.profile != e.profile || r.unit != e.unit || r.pool != e.pool ||
          r.k != e.k || r.m != e.m || r.fmt != e.fmt)
        fail($sformatf(
             "migrate job %0d: mres tier %0d prof %0d unit %0d pool %0d k %0d m %0d, expected %0d %0d %0d %0d %0d %0d",
             job,
             r.tier,
             r.profile,
             r.unit,
             r.pool,
             r.k,
             r.m,
             e.tier,
             e.profile,
             e.unit,
             e.pool,
             e.k,
             e.m
             ));
      if (w.job != job || !w.mig || w.tier != e.tier || w.profile != e.profile || w.fmt != e.fmt ||
          w.unit != e.unit || w.pool != e.pool || w.k != e.k || w.m != e.m || w.l != e.l ||
          w.rec != aux_of(
              job
          ))
        fail($sformatf("migrate job %0d: plan fields differ (mig %0d l %0d rec 0x%h)", job, w.mig,
                       w.l, w.rec));
      got = hlists[nlist];
      if (got.size() != e.k + e.m)
        fail($sformatf("migrate job %0d: %0d handles, expected %0d", job, got.size(), e.k + e.m));
      foreach (got[i]) begin
        longint unsigned h = got[i];
        if (!owner.exists(h) || owner[h] != -1 || handle_pool[h] != e.pool)
          fail($sformatf("migrate job %0d: handle 0x%h not free in pool %0d", job, h, e.pool));
        owner[h] = job;
      end
      live_jobs[job] = e.pool;
    end
  endtask

  task automatic migrate(int job, int p, longint unsigned len, longint unsigned ctime,
                         longint unsigned clen, int old_tier, int buffers = -1,
                         bit archive = 0);
    expect_t e = model_mig(p, now_value, ctime, len, clen, old_tier, buffers, archive);
    int nres = mresults.size();
    int nplan = wplans.size();
    int nlist = hlists.size();
    int nsplan = splans.size();
    int ntcpl = tcpl_jobs.size();
    hlist_t got;
    drive_madm(job, p, len, ctime, clen, old_tier, archive);
    check_mig(job, e, nres, nplan, nlist, got);
    if (splans.size() != nsplan || tcpl_jobs.size() != ntcpl)
      fail($sformatf("migrate job %0d: source plan or tcpl sent", job));
  endtask

  // tier a MIGRATE gets under policy p at the frozen clock
  function automatic int tier_of(int p, longint unsigned ctime);
    expect_t e = model(p, now_value, ctime, 100000, -1);
    return e.tier;
  endfunction

  // releases go out one per cycle from a queue, so that back-to-back pulses do not depend on the
  // order of nonblocking assignments within one time step
  typedef struct {
    int job;
    bit abort;
  } rel_t;
  rel_t rel_q[$];

  always @(posedge clk) begin
    if (rel_q.size() != 0) begin
      automatic rel_t r = rel_q.pop_front();
      jrel_valid <= 1'b1;
      jrel_job   <= 4'(r.job);
      jrel_abort <= r.abort;
    end else begin
      jrel_valid <= 1'b0;
    end
  end

  task automatic release_job(int job, bit abort);
    rel_t r;
    r.job   = job;
    r.abort = abort;
    rel_q.push_back(r);
    foreach (owner[h]) if (owner[h] == job) owner[h] = abort ? -1 : -2;
    live_jobs.delete(job);
    @(posedge clk);
  endtask

  // wait until every queued release has been seen by the unit
  task automatic release_sync();
    while (rel_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // admit with the clock frozen at now_value
  task automatic put(int job, int p, longint unsigned len, longint unsigned ctime,
                     int buffers = -1);
    expect_t e = model(p, now_value, ctime, len, buffers);
    hlist_t  got;
    admit(job, p, len, ctime, e, got);
  endtask

  task automatic set_clock(longint unsigned value, bit [31:0] inc);
    reg_write(A_CLK_INC, inc);
    reg_write(A_CLK_LO, value[31:0]);
    reg_write(A_CLK_HI, value[63:32]);
    now_value = value;
  endtask

  function automatic int pool_status_field(bit [31:0] s, int lsb);
    return int'((s >> lsb) & 32'h7F);
  endfunction

  task automatic drain_idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- common set-up
  policy_t base_policy;

  task automatic common_setup();
    set_profile(0, 1, 2);  // replication, three copies
    set_profile(1, 4, 2);
    set_profile(2, 8, 3, 1);
    set_profile(3, 16, 4, 2);
    set_profile(4, 2, 0);
    set_profile(5, 1, 0);
    set_profile(6, 3, 1);
    set_profile(7, 0, 0);  // invalid
    base_policy.thr[0] = 64'd1000;
    base_policy.thr[1] = 64'd1_000_000;
    base_policy.thr[2] = 64'h0000_0002_0000_0010;
    base_policy.thr[3] = 64'h0000_0100_8000_0000;
    for (int i = 0; i < 4; i++) begin
      base_policy.pool[i] = 4'(i);
      base_policy.prof[i] = 3'(i + 1 > 3 ? 3 : i + 1);
      base_policy.unit[i] = 2'(i % 3);
    end
    base_policy.small_len = 32'd4096;
    base_policy.repl = 3'd0;
    base_policy.valid = 1'b1;
    set_policy(1, base_policy);
    for (int f = 0; f < 4; f++) setup_pool(f, 10, 64'd1048576);
  endtask

  // ---------------------------------------------------------------- cases
  task automatic case_tier_rule();
    policy_t v = base_policy;
    longint unsigned now = 64'h0000_0200_0000_0000;
    for (int f = 0; f < 4; f++) supply(f, 200);
    set_clock(now, 32'd0);
    drain_idle(200);
    // ctime later than the clock
    put(0, 1, 10000, now + 5);
    release_job(0, 0);
    put(1, 1, 10000, 64'hFFFF_FFFF_FFFF_FFFF);
    release_job(1, 0);
    // each threshold exactly and one below
    for (int i = 0; i < 4; i++) begin
      put(2, 1, 20000, now - v.thr[i]);
      release_job(2, 0);
      put(3, 1, 20000, now - v.thr[i] + 1);
      release_job(3, 0);
    end
    // age zero below threshold zero
    put(4, 1, 20000, now);
    release_job(4, 0);
    // thresholds out of order: the highest index that the age reaches wins
    v.thr[1] = 64'd5;
    v.thr[2] = 64'hFFFF_FFFF_FFFF_FFFF;
    v.thr[3] = 64'd7;
    set_policy(2, v);
    put(5, 2, 20000, now - 6);
    release_job(5, 0);
    put(6, 2, 20000, now - 7);
    release_job(6, 0);
    // a policy write during an admission is seen by the next one only
    begin
      expect_t e_old;
      expect_t e_new;
      hlist_t  got;
      e_old = model(2, now, now - 6, 20000, -1);
      fork
        admit(11, 2, 20000, now - 6, e_old, got);
        begin
          wait (!adm_ready);
          reg_write(pol_addr(2, 6'h24), {22'd0, 2'd2, 1'b0, 3'd3, 4'd2});
        end
      join
      release_job(11, 0);
      pol[2].unit[1] = 2'd2;
      pol[2].prof[1] = 3'd3;
      pol[2].pool[1] = 4'd2;
      e_new = model(2, now, now - 6, 20000, -1);
      if (e_new.pool == e_old.pool) fail("policy change not visible to the model");
      put(12, 2, 20000, now - 6);
      release_job(12, 0);
    end
    // invalid policy and unit code 3
    v = base_policy;
    v.valid = 0;
    set_policy(3, v);
    put(7, 3, 20000, now - 10);
    v = base_policy;
    v.unit[0] = 2'd3;
    set_policy(4, v);
    put(8, 4, 20000, now);
    put(9, 4, 20000, now - 2_000_000);
    release_job(9, 0);
    // invalid profile
    v = base_policy;
    v.prof[0] = 3'd7;
    set_policy(5, v);
    put(10, 5, 20000, now);
    // locally repairable profiles, and l above m
    set_profile(7, 12, 4, 2);
    put(13, 5, 20000, now);
    release_job(13, 0);
    set_profile(7, 12, 4, 4);
    put(14, 5, 20000, now);
    release_job(14, 0);
    set_profile(7, 12, 2, 3);
    put(15, 5, 20000, now);
    set_profile(7, 0, 0);
    // word 15 of a policy page is unmapped
    begin
      bit [31:0] d;
      reg_read(pol_addr(1, 6'h3C), d, 1);
      reg_write(pol_addr(1, 6'h3C), 32'd1, 1);
      reg_read(pol_addr(1, 6'h24), d);
      if (d != tier_word(v, 1))
        fail($sformatf("TIER1 read back 0x%h", d));
      reg_read(pol_addr(1, 6'h0C), d);
      if (d != v.thr[1][63:32]) fail($sformatf("THR1_HI read back 0x%h", d));
    end
  endtask

  task automatic case_small();
    policy_t v = base_policy;
    longint unsigned now = 64'd50_000_000;
    for (int f = 0; f < 4; f++) supply(f, 200);
    set_clock(now, 32'd0);
    drain_idle(200);
    v.small_len = 32'd8192;
    v.repl = 3'd5;  // k 1, m 0
    set_policy(6, v);
    put(0, 6, 1, now - 2_000_000);
    release_job(0, 0);
    put(1, 6, 8191, now - 2_000_000);
    release_job(1, 0);
    put(2, 6, 8192, now - 2_000_000);
    release_job(2, 0);
    v.repl = 3'd0;  // k 1, m 2
    set_policy(7, v);
    put(3, 7, 100, now);
    release_job(3, 0);
    // a replication profile whose k is not 1
    v.repl = 3'd4;
    set_policy(8, v);
    put(4, 8, 100, now);
    put(5, 8, 8192, now);
    release_job(5, 0);
  endtask

  task automatic case_too_large();
    policy_t v = base_policy;
    longint unsigned now = 64'd10;
    int job = 0;
    int ks[4] = '{1, 3, 8, 16};
    int pr[4] = '{5, 6, 2, 3};
    longint unsigned sizes[3] = '{64'd1048576, 64'd20480 + 64'd4096 * 3 + 64'd192, 64'd8192};
    set_clock(now, 32'd0);
    for (int f = 0; f < 4; f++) supply(f, 1000);
    drain_idle(300);
    for (int unit = 0; unit < 3; unit++) begin
      for (int ki = 0; ki < 4; ki++) begin
        for (int si = 0; si < 3; si++) begin
          longint unsigned limit;
          longint unsigned len;
          v = base_policy;
          v.thr[0] = 0;
          v.thr[1] = 64'hFFFF_FFFF_FFFF_FFFF;
          v.thr[2] = 64'hFFFF_FFFF_FFFF_FFFF;
          v.thr[3] = 64'hFFFF_FFFF_FFFF_FFFF;
          v.unit[0] = 2'(unit);
          v.prof[0] = 3'(pr[ki]);
          v.pool[0] = 4'(si);
          v.small_len = 0;
          set_policy(9, v);
          if (bufsize[si] != sizes[si]) begin
            reg_write(pool_addr(si, 6'h14), 32'(sizes[si]));
            bufsize[si] = sizes[si];
          end
          limit = fit_limit(sizes[si], unit, ks[ki]);
          // largest len whose worst case fits
          len   = limit - 8 * ((limit + 65535) / 65536);
          while (worst_size(len + 1) <= limit) len++;
          while (len > 0 && worst_size(len) > limit) len--;
          if (len >= 1 && len <= 32'hFFFF_FFFF) begin
            put(job, 9, len, now);
            if (live_jobs.exists(job)) release_job(job, 0);
            job = (job + 1) % 16;
          end
          if (len + 1 <= 32'hFFFF_FFFF) begin
            put(job, 9, len + 1, now);
            if (live_jobs.exists(job)) release_job(job, 0);
            job = (job + 1) % 16;
          end
          if (len >= 2) begin
            put(job, 9, len - 1, now);
            if (live_jobs.exists(job)) release_job(job, 0);
            job = (job + 1) % 16;
          end
          // the eight-byte header of a new block: len a multiple of 65536 and one more
          if (limit > 65544) begin
            put(job, 9, 65536, now);
            if (live_jobs.exists(job)) release_job(job, 0);
            job = (job + 1) % 16;
          end
          drain_idle(60);
        end
      end
    end
  endtask

  task automatic case_no_buffer();
    bit [31:0] st_before, st_after, cons_before, cons_after;
    int cmds;
    longint unsigned now = 64'd100;
    set_clock(now, 32'd0);
    drain_idle(50);
    // pool 0 has an empty ring and an empty store
    reg_read(pool_addr(0, 6'h18), st_before);
    reg_read(pool_addr(0, 6'h10), cons_before);
    cmds = rd_cmds;
    put(0, 1, 100000, now, 0);
    reg_read(pool_addr(0, 6'h18), st_after);
    reg_read(pool_addr(0, 6'h10), cons_after);
    if (st_after != st_before || cons_after != cons_before || rd_cmds != cmds)
      fail($sformatf(
           "NO_BUFFER admission changed the pool: status 0x%h -> 0x%h cons %0d -> %0d",
           st_before,
           st_after,
           cons_before,
           cons_after
           ));
    if (prof_busy != 0) fail($sformatf("prof_busy 0x%h after a failed admission", prof_busy));
    // one buffer short, the store then holds what the ring gave
    supply(0, 5);
    drain_idle(200);
    put(1, 1, 100000, now, 5);
    reg_read(pool_addr(0, 6'h18), st_after);
    if (pool_status_field(st_after, 8) != 5 || pool_status_field(st_after, 16) != 0)
      fail($sformatf(
           "store %0d held %0d after NO_BUFFER, expected 5 and 0",
           pool_status_field(
               st_after, 8
           ),
           pool_status_field(
               st_after, 16
           )
           ));
    // exactly enough, the last one still in the ring
    supply(0, 1);
    put(2, 1, 100000, now, 6);
    reg_read(pool_addr(0, 6'h18), st_after);
    if (pool_status_field(st_after, 16) != 6)
      fail($sformatf("held %0d, expected 6", pool_status_field(st_after, 16)));
    release_job(2, 0);
    drain_idle(5);
    reg_read(pool_addr(0, 6'h18), st_after);
    if (st_after != 0) fail($sformatf("pool status 0x%h after release, expected 0", st_after));
  endtask

  task automatic case_pool_error();
    bit [31:0] st;
    longint unsigned now = 64'd10_000_000;
    set_clock(now, 32'd0);
    supply(1, 40);
    drain_idle(200);
    // the next refill of pool 0 fails
    err_lo = ring_base[0];
    err_hi = ring_base[0] + 64'h10_0000;
    supply(0, 20);
    drain_idle(200);
    reg_read(pool_addr(0, 6'h18), st);
    if (st[0] != 1'b1)
      fail($sformatf("pool 0 not failed after a ring read error, status 0x%h", st));
    pool_failed[0] = 1;
    put(0, 1, 100000, now);
    // other pools go on
    put(1, 1, 100000, now - 1_000_000);
    release_job(1, 0);
    // a disabled pool
    reg_write(pool_addr(1, 6'h1C), 32'd0);
    pool_enabled[1] = 0;
    put(2, 1, 100000, now - 1_000_000);
    // clear and recover
    err_lo = 0;
    err_hi = 0;
    reg_write(pool_addr(0, 6'h1C), 32'd3);
    pool_failed[0] = 0;
    reg_read(pool_addr(0, 6'h18), st);
    if (st[0] != 1'b0) fail($sformatf("pool 0 still failed after CLEAR"));
    supply(0, 10);
    drain_idle(200);
    put(3, 1, 100000, now);
    release_job(3, 0);
    // base and size cannot change while enabled, and PROD must be inside the ring
    reg_write(pool_addr(0, 6'h00), 32'h40, 1);
    reg_write(pool_addr(0, 6'h08), 32'd5, 1);
    reg_write(pool_addr(0, 6'h0C), 32'd1024, 1);
    reg_write(pool_addr(0, 6'h10), 32'd0, 1);
    reg_write(pool_addr(0, 6'h18), 32'd0, 1);
    reg_write(pool_addr(0, 6'h20), 32'd0, 1);
    reg_write(pool_addr(1, 6'h08), 32'd2, 1);
    reg_write(pool_addr(1, 6'h08), 32'd17, 1);
    // a ring read error while an admission waits for that read
    begin
      policy_t v = base_policy;
      expect_t e;
      hlist_t  got;
      v.pool[0] = 4'd2;
      set_policy(14, v);
      e = model(14, now, now, 100000, -1);
      e.status = EN_ST_POOL_ERROR;
      dma_latency = 400;
      err_lo = ring_base[2];
      err_hi = ring_base[2] + 64'h10_0000;
      wait_cycles = 0;
      supply(2, 30);
      admit(13, 14, 100000, now, e, got);
      if (wait_cycles == 0) fail("the admission did not wait for the failing read");
      dma_latency = DMA_LATENCY_DEFAULT;
      err_lo = 0;
      err_hi = 0;
    end
  endtask

  // six RS(8,3) PUTs to one pool while the earlier jobs hold their buffers
  task automatic case_six_puts();
    bit [31:0] st;
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    set_clock(now, 32'd0);
    v.prof[0] = 3'd2;
    v.unit[0] = 2'd2;
    set_policy(10, v);
    supply(0, 100);
    drain_idle(300);
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 8) != 64)
      fail($sformatf("store holds %0d, expected 64", pool_status_field(st, 8)));
    for (int j = 0; j < 6; j++) put(j, 10, 500000, now);
    if (prof_busy != 8'h04)
      fail($sformatf("prof_busy 0x%h with six RS(8,3) jobs, expected 0x04", prof_busy));
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 16) != 66)
      fail($sformatf("held %0d, expected 66", pool_status_field(st, 16)));
    for (int j = 0; j < 6; j++) release_job(j, 0);
    drain_idle(100);
    if (prof_busy != 8'h00) fail($sformatf("prof_busy 0x%h after the releases", prof_busy));
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 16) != 0 || pool_status_field(st, 8) != 100 - 66)
      fail($sformatf(
           "after release held %0d store %0d", pool_status_field(st, 16), pool_status_field(st, 8)
           ));
  endtask

  // back-to-back RS(16,4) PUTs to one pool
  task automatic case_rs16();
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    set_clock(now, 32'd0);
    v.prof[0] = 3'd3;
    v.unit[0] = 2'd0;
    set_policy(11, v);
    reg_write(pool_addr(0, 6'h1C), 32'd0);
    reg_write(pool_addr(0, 6'h08), 32'd12);
    reg_write(pool_addr(0, 6'h1C), 32'd1);
    ring_log[0]  = 12;
    ring_prod[0] = 0;
    supply(0, 2000);
    drain_idle(300);
    wait_cycles = 0;
    for (int n = 0; n < 40; n++) begin
      int job = n % 16;
      if (live_jobs.exists(job)) release_job(job, 0);
      put(job, 11, 1000000, now);
    end
    $display("rs16: %0d cycles waiting for buffers over %0d refill reads", wait_cycles, rd_cmds);
    if (wait_cycles != 0) fail($sformatf("admissions waited %0d cycles for buffers", wait_cycles));
    foreach (live_jobs[j]) release_job(j, 0);
  endtask

  // aborts return every buffer, also while the store is full
  task automatic case_abort();
    bit [31:0] st;
    int free_count;
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    set_clock(now, 32'd0);
    v.prof[0] = 3'd3;  // RS(16,4)
    set_policy(12, v);
    v.pool[0] = 4'd1;
    set_policy(13, v);
    supply(0, 100);
    supply(1, 300);
    drain_idle(300);
    // two jobs of pool 0 take 40, refill tops the store up to 64 from the ring
    put(0, 12, 100000, now);
    put(1, 12, 100000, now);
    drain_idle(200);
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 8) != 60 || pool_status_field(st, 16) != 40)
      fail($sformatf(
           "store %0d held %0d, expected 60 and 40",
           pool_status_field(
               st, 8
           ),
           pool_status_field(
               st, 16
           )
           ));
    // the window has room for every return, so all 40 move back at once
    release_job(0, 1);
    release_job(1, 1);
    drain_idle(100);
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 8) != 100 || pool_status_field(st, 16) != 0)
      fail($sformatf(
           "after abort store %0d held %0d, expected 100 and 0",
           pool_status_field(
               st, 8
           ),
           pool_status_field(
               st, 16
           )
           ));
    // the job slots are reused at once on another pool
    for (int j = 0; j < 14; j++) put(j, 13, 100000, now);
    for (int j = 0; j < 14; j++) release_job(j, j % 2);
    // pool 0 now serves 100 buffers from its store, nothing more in its ring
    for (int j = 0; j < 5; j++) put(j, 12, 100000, now);
    put(5, 12, 100000, now, 0);
    for (int j = 0; j < 5; j++) release_job(j, 1);
    drain_idle(200);
    // every handle of pool 0 is back in the block
    free_count = 0;
    foreach (owner[h]) if (handle_pool[h] == 0 && owner[h] == -1) free_count++;
    reg_read(pool_addr(0, 6'h18), st);
    if (free_count != 100) fail($sformatf("test lost pool 0 handles: %0d free", free_count));
    if (pool_status_field(st, 8) != 100 || pool_status_field(st, 16) != 0)
      fail($sformatf("final store %0d held %0d", pool_status_field(st, 8), pool_status_field(st, 16)
           ));
    if (u_dut.u_pool.u_regs.g_pool[0].ret != 0)
      fail($sformatf("%0d returns waiting, expected none", u_dut.u_pool.u_regs.g_pool[0].ret));
    // the returned buffers are taken next
    for (int j = 0; j < 5; j++) put(j, 12, 100000, now);
    for (int j = 0; j < 5; j++) release_job(j, 0);
    // an abort that arrives while the job's handles are still being read waits for them
    begin
      expect_t e = model(12, now, now, 100000, -1);
      hlist_t  got;
      supply(0, 100);
      drain_idle(300);
      hold_whdl = 1;
      fork
        admit(6, 12, 100000, now, e, got);
      join_none
      wait (u_dut.u_pool.al_active && u_dut.u_pool.whdl_count == 4);
      @(posedge clk);
      release_job(6, 1);
      release_sync();
      #1;
      if (!u_dut.u_pool.jh_valid) fail("abort of a job being allocated was not held back");
      repeat (5) @(posedge clk);
      hold_whdl = 0;
      wait fork;
      foreach (got[i]) owner[got[i]] = -1;
      live_jobs.delete(6);
      drain_idle(200);
      reg_read(pool_addr(0, 6'h18), st);
      if (pool_status_field(st, 16) != 0)
        fail($sformatf("held %0d after an early abort", pool_status_field(st, 16)));
      for (int j = 0; j < 5; j++) put(j, 12, 100000, now);
      for (int j = 0; j < 5; j++) release_job(j, 1);
      drain_idle(200);
    end
    if (prof_busy != 0) drain_idle(2);
    if (prof_busy != 0) fail($sformatf("prof_busy 0x%h with no job", prof_busy));
  endtask

  // cycles in which a waiting admission on pool 2 has its buffers in the store, its pool has
  // failed and the two-cycle-old pool state does not show it yet
  int late_races = 0;

  always @(posedge clk)
    if (rst_n && u_dut.u_adm.adm_state == 3'd2 && !u_dut.u_pool.pq_live && u_dut.u_pool.pq_ok &&
        u_dut.u_pool.u_regs.g_pool[2].stored >= 8'(u_dut.u_pool.pq_need))
      late_races++;

  // a pool that fails in the cycles in which its buffers arrive, and a clear while waiting
  task automatic case_late_fail();
    bit [31:0] st;
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    expect_t e;
    hlist_t got;
    set_clock(now, 32'd0);
    set_profile(7, 6, 2);
    v.prof[0] = 3'd7;
    v.pool[0] = 4'd2;
    set_policy(14, v);
    e = model(14, now, now, 100000, -1);
    e.status = EN_ST_POOL_ERROR;
    dma_latency = 400;
    // eight good entries, then a read of four that fails
    err_lo = ring_base[2] + 64'd64;
    err_hi = ring_base[2] + 64'd96;
    wait_cycles = 0;
    supply(2, 12);
    fork
      admit(13, 14, 100000, now, e, got);
    join_none
    wait (u_dut.u_adm.adm_state == 3'd2);
    reg_write(pool_addr(2, 6'h1C), 32'd3, 1);
    reg_read(pool_addr(2, 6'h18), st);
    if (st[0] != 1'b0) fail("pool failed before its read came back");
    pool_failed[2] = 1;
    wait fork;
    if (wait_cycles < 300) fail($sformatf("admission waited only %0d cycles", wait_cycles));
    if (late_races == 0) fail("the failure did not meet the arrival of the buffers");
    dma_latency = DMA_LATENCY_DEFAULT;
    err_lo = 0;
    err_hi = 0;
    reg_write(pool_addr(2, 6'h1C), 32'd3);
    pool_failed[2] = 0;
  endtask

  // allocations over the waiting handles of a set: fewer, as many and more than needed
  int takes[3];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pool.alloc_start && u_dut.u_pool.al_take) begin
      if (u_dut.u_pool.al_pick_wait < u_dut.u_pool.pq_need) takes[0]++;
      else if (u_dut.u_pool.al_pick_wait == u_dut.u_pool.pq_need) takes[1]++;
      else takes[2]++;
    end
  end

  // admissions while every set holds returns, and admissions over the waiting handles of a set
  task automatic case_setstall();
    bit [31:0] st;
    bit [31:0] cons;
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    expect_t e;
    hlist_t got;
    int prof_cycle[4] = '{6, 2, 1, 3};
    int take_cycle[5] = '{6, 6, 2, 1, 3};
    set_clock(now, 32'd0);

    // sixteen aborted jobs leave every set with returns, which the mover takes back to the store
    v.prof[0] = 3'd6;  // k 3, m 1
    set_policy(12, v);
    v.pool[0] = 4'd1;
    set_policy(13, v);
    supply(0, 600);
    supply(1, 20);
    drain_idle(300);
    for (int j = 0; j < 16; j++) put(j, 12, 100000, now);
    drain_idle(300);
    for (int j = 0; j < 16; j++) release_job(j, 1);
    release_sync();
    drain_idle(300);
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 8) != 127 || u_dut.u_pool.u_regs.g_pool[0].stored != 128 ||
        u_dut.u_pool.u_regs.g_pool[0].ret != 0 || !u_dut.u_pool.free_any)
      fail($sformatf(
           "STATUS store %0d, store %0d returns %0d free set %0d, expected 127, 128, 0 and one",
           pool_status_field(
               st, 8
           ),
           u_dut.u_pool.u_regs.g_pool[0].stored,
           u_dut.u_pool.u_regs.g_pool[0].ret,
           u_dut.u_pool.free_any
           ));

    // another pool is served
    put(0, 13, 100000, now);

    // the pool serves jobs of every profile size while aborts come and go
    for (int n = 0; n < 48; n++) begin
      int job = n % 16;
      if (live_jobs.exists(job)) release_job(job, (n % 5) != 0);
      v = base_policy;
      v.prof[0] = 3'(prof_cycle[n%4]);
      set_policy(15, v);
      put(job, 15, 100000, now);
    end
    foreach (live_jobs[j]) release_job(j, 1);
    release_sync();
    drain_idle(400);

    // a set of 20 returns followed by jobs of four
    v = base_policy;
    v.prof[0] = 3'd3;
    set_policy(15, v);
    put(0, 15, 100000, now);
    release_job(0, 1);
    release_sync();
    drain_idle(200);
    for (int j = 1; j < 5; j++) put(j, 12, 100000, now);
    for (int j = 1; j < 5; j++) release_job(j, 1);
    release_sync();
    drain_idle(200);

    // sixteen live jobs, job 0 with 20 buffers of pool 1. Job 0 is aborted one cycle before job j,
    // so the mover is still busy with its 20 handles when the admission of j finds no free set
    // and takes over the set that j has just left.
    supply(1, 20);
    drain_idle(300);
    v = base_policy;
    v.pool[0] = 4'd1;
    v.prof[0] = 3'd3;
    set_policy(14, v);
    put(0, 14, 100000, now);
    for (int j = 1; j < 16; j++) begin
      v = base_policy;
      v.prof[0] = 3'(take_cycle[j%5]);
      set_policy(15, v);
      put(j, 15, 100000, now);
    end
    for (int n = 0; n < 30; n++) begin
      int job = 1 + n % 15;
      v = base_policy;
      v.prof[0] = 3'(take_cycle[(job+n/15+1)%5]);
      set_policy(15, v);
      release_job(0, 1);
      release_job(job, 1);
      put(job, 15, 100000, now);
      put(0, 14, 100000, now);
    end
    foreach (live_jobs[j]) release_job(j, 1);
    release_sync();
    drain_idle(600);
    $display("setstall: sets taken over with fewer %0d, as many %0d, more %0d", takes[0], takes[1],
             takes[2]);
    if (takes[0] == 0 || takes[1] == 0 || takes[2] == 0)
      fail("a kind of set take-over was not seen");

    // every returned handle is in the store or in the ring
    reg_read(pool_addr(0, 6'h18), st);
    reg_read(pool_addr(0, 6'h10), cons);
    begin
      int free_count = 0;
      int in_block = int'(u_dut.u_pool.u_regs.g_pool[0].stored) +
          int'(u_dut.u_pool.u_regs.g_pool[0].ret);
      foreach (owner[h]) if (handle_pool[h] == 0 && owner[h] == -1) free_count++;
      if (pool_status_field(st, 16) != 0)
        fail($sformatf("held %0d after the last abort", pool_status_field(st, 16)));
      if (in_block + ring_count(0, int'(cons)) != free_count)
        fail($sformatf(
             "store %0d, returns %0d, ring %0d, expected %0d free handles",
             u_dut.u_pool.u_regs.g_pool[0].stored,
             u_dut.u_pool.u_regs.g_pool[0].ret,
             ring_count(
                 0, int'(cons)
             ),
             free_count
             ));
    end
  endtask

  // longest run of cycles in which a waiting admission sees no free set
  int set_waits = 0;
  int set_wait_max = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_adm.adm_state == 3'd2 && !u_dut.u_pool.free_any) set_waits++;
    else set_waits = 0;
    if (set_waits > set_wait_max) set_wait_max = set_waits;
  end

  // sixteen aborted jobs of one pool hold eight buffers each while its store is full, and other
  // pools are still served
  task automatic case_abort_flood();
    bit [31:0] st;
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    int free_count = 0;
    set_clock(now, 32'd0);
    set_profile(7, 6, 2);
    v.small_len = 32'd0;
    v.prof[0] = 3'd7;
    set_policy(12, v);
    v.pool[0] = 4'd1;
    v.prof[0] = 3'd1;  // RS(4,2)
    set_policy(13, v);
    setup_pool(0, 8, 64'd16384);
    supply(0, 192);
    supply(1, 30);
    drain_idle(400);
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 8) != 64)
      fail($sformatf("store of pool 0 holds %0d, expected 64", pool_status_field(st, 8)));

    // sixteen jobs hold 128 buffers and the store fills again behind them
    for (int j = 0; j < 16; j++) put(j, 12, 500 + 160 * j, now);
    drain_idle(400);
    reg_read(pool_addr(0, 6'h18), st);
    if (pool_status_field(st, 8) != 64 || pool_status_field(st, 16) != 127 ||
        u_dut.u_pool.u_regs.g_pool[0].held != 128)
      fail($sformatf(
           "store %0d held %0d, expected 64 and 128",
           pool_status_field(st, 8),
           u_dut.u_pool.u_regs.g_pool[0].held
           ));

    // all sixteen fail, and three PUTs to pool 0's neighbour follow one by one
    for (int j = 0; j < 16; j++) release_job(j, 1);
    set_wait_max = 0;
    for (int j = 0; j < 3; j++) begin
      put(j, 13, 500, now);
      release_job(j, 0);
      drain_idle(20);
    end
    $display("abort_flood: longest wait for a free set %0d cycles", set_wait_max);
    drain_idle(400);

    // every buffer of pool 0 is back in its store, and the status saturates
    reg_read(pool_addr(0, 6'h18), st);
    foreach (owner[h]) if (handle_pool[h] == 0 && owner[h] == -1) free_count++;
    if (free_count != 192 || u_dut.u_pool.u_regs.g_pool[0].stored != 192 ||
        u_dut.u_pool.u_regs.g_pool[0].ret != 0 || pool_status_field(st, 8) != 127 ||
        pool_status_field(st, 16) != 0)
      fail($sformatf(
           "pool 0: %0d free, store %0d, returns %0d, STATUS store %0d held %0d",
           free_count,
           u_dut.u_pool.u_regs.g_pool[0].stored,
           u_dut.u_pool.u_regs.g_pool[0].ret,
           pool_status_field(st, 8),
           pool_status_field(st, 16)
           ));
    reg_read(pool_addr(1, 6'h18), st);
    if (pool_status_field(st, 8) + ring_count(1, int'(u_dut.u_pool.u_regs.g_pool[1].cons)) != 12)
      fail($sformatf("pool 1 store %0d, expected 12 with its ring", pool_status_field(st, 8)));
  endtask

  // CONS passes an entry only when its read has returned, and software refills behind it
  task automatic case_cons_late();
    bit [31:0] d;
    policy_t v = base_policy;
    longint unsigned now = 64'd5000;
    int written = 0;
    int free_count = 0;
    set_clock(now, 32'd0);
    set_profile(7, 2, 1);
    v.small_len = 32'd0;
    v.prof[0] = 3'd7;
    v.pool[0] = 4'd3;
    set_policy(7, v);
    setup_pool(3, 3, 64'd16384);
    dma_latency = 200;
    latency_spread = 400;
    supply(3, 7);
    fork
      wait (rd_q.size() != 0);
      repeat (100) @(posedge clk);
    join_any
    disable fork;
    if (rd_q.size() == 0) fail("no refill read issued");
    reg_read(pool_addr(3, 6'h10), d);
    if (d != 0) fail($sformatf("CONS %0d while its read is in flight, expected 0", d));

    // the ring cannot be moved or resized under a read in flight
    reg_write(pool_addr(3, 6'h1C), 32'd0);
    reg_write(pool_addr(3, 6'h08), 32'd3, 1);
    reg_write(pool_addr(3, 6'h00), ring_base[3][31:0], 1);
    reg_write(pool_addr(3, 6'h04), ring_base[3][63:32], 1);
    reg_write(pool_addr(3, 6'h1C), 32'd1);

    // software writes seven more handles into the entries that CONS has passed
    while (written < 7) begin
      int room;
      reg_read(pool_addr(3, 6'h10), d);
      room = 7 - ring_count(3, int'(d));
      if (room > 7 - written) room = 7 - written;
      if (room > 0) begin
        supply(3, room);
        written += room;
      end else begin
        repeat (20) @(posedge clk);
      end
    end
    if (ring_prod[3] != 6) fail($sformatf("PROD %0d, expected 6", ring_prod[3]));

    // four RS(2,1) PUTs take twelve of the fourteen handles, each once
    for (int j = 0; j < 4; j++) put(j, 7, 100 + 2600 * j, now);
    repeat (1500) @(posedge clk);
    reg_read(pool_addr(3, 6'h10), d);
    if (d != 6) fail($sformatf("CONS %0d after every read returned, expected 6", d));
    foreach (owner[h]) if (handle_pool[h] == 3 && owner[h] == -1) free_count++;
    if (free_count != 2 || u_dut.u_pool.u_regs.g_pool[3].stored != 2)
      fail($sformatf("%0d free handles and %0d stored, expected 2", free_count,
                     u_dut.u_pool.u_regs.g_pool[3].stored));
    reg_write(pool_addr(3, 6'h1C), 32'd0);
    reg_write(pool_addr(3, 6'h08), 32'd4);
    dma_latency = DMA_LATENCY_DEFAULT;
    latency_spread = 0;
  endtask

  // staged clock writes and the increment
  task automatic case_clock();
    bit [31:0] lo, hi, d;
    longint unsigned t0, t1, start;
    longint unsigned value;
    bit [31:0] inc = 32'd136533;
    reg_write(A_CLK_INC, 32'd0);
    reg_write(A_CLK_LO, 32'hFFFF_FF00);
    reg_read(A_CLK_LO, lo);
    reg_read(A_CLK_HI, hi);
    if ({hi, lo} != 64'd0) fail($sformatf("staged low half visible: 0x%h%h", hi, lo));
    reg_write(A_CLK_HI, 32'h0000_0005);
    reg_read(A_CLK_LO, lo);
    reg_read(A_CLK_HI, hi);
    if ({hi, lo} != 64'h0000_0005_FFFF_FF00) fail($sformatf("clock 0x%h%h after load", hi, lo));
    reg_read(A_CLK_INC, d);
    if (d != 0) fail($sformatf("CLK_INC read 0x%h", d));
    // increment with the fraction carried, across the 32-bit boundary
    reg_write(A_CLK_INC, inc);
    treg_valid <= 1'b1;
    treg_write <= 1'b1;
    treg_addr  <= A_CLK_HI;
    treg_wdata <= 32'h0000_0005;
    t0 = cycle;
    @(posedge clk);
    treg_valid <= 1'b0;
    do @(posedge clk); while (!treg_done);
    repeat (300) @(posedge clk);
    treg_valid <= 1'b1;
    treg_write <= 1'b0;
    treg_addr  <= A_CLK_LO;
    t1 = cycle;
    @(posedge clk);
    treg_valid <= 1'b0;
    do @(posedge clk); while (!treg_done);
    lo = treg_rdata;
    reg_read(A_CLK_HI, hi);
    value = 64'h0000_0005_FFFF_FF00 + ((t1 - t0 - 1) * 64'(inc)) / 65536;
    if ({hi, lo} != value)
      fail($sformatf("clock 0x%h%h after %0d cycles, expected 0x%h", hi, lo, t1 - t0 - 1, value));
    // CLK_HI returns the half captured by the last CLK_LO read
    repeat (100) @(posedge clk);
    reg_read(A_CLK_HI, d);
    if (d != hi) fail($sformatf("CLK_HI changed without a CLK_LO read"));
    // a load in the cycle of an admission: the admission sees the old value
    begin
      policy_t v = base_policy;
      expect_t e;
      hlist_t  got;
      supply(3, 100);
      supply(0, 100);
      reg_write(A_CLK_INC, 32'd0);
      set_clock(64'd2000, 32'd0);
      drain_idle(300);
      reg_write(A_CLK_LO, 32'h8000_0000);
      start = cycle;
      fork
        begin
          treg_valid <= 1'b1;
          treg_write <= 1'b1;
          treg_addr  <= A_CLK_HI;
          treg_wdata <= 32'h0000_0200;
          @(posedge clk);
          treg_valid <= 1'b0;
        end
        begin
          @(posedge clk);
          e = model(1, 64'd2000, 64'd0, 100000, -1);
          admit(0, 1, 100000, 0, e, got);
        end
      join
      release_job(0, 0);
      now_value = 64'h0000_0200_8000_0000;
      put(1, 1, 100000, 0);
      release_job(1, 0);
    end
  endtask

  // register accesses from the first cycle after reset
  task automatic case_reset_access();
    bit [31:0] d;
    reg_write(pol_addr(63, 6'h30), 32'h1234_5678);
    reg_read(pol_addr(63, 6'h30), d);
    if (d != 32'h1234_5678) fail($sformatf("SMALL read back 0x%h", d));
    reg_read(pool_addr(15, 6'h18), d);
    if (d != 0) fail($sformatf("pool status 0x%h after reset", d));
    reg_read(A_CLK_LO, d);
    if (d != 0) fail($sformatf("clock 0x%h after reset", d));
    reg_read(16'h001C, d, 1);
    reg_read(16'h3400, d, 1);
    reg_read(pool_addr(3, 6'h14), d);
    if (d != 0) fail($sformatf("BUFSIZE 0x%h after reset", d));
    reg_read(pol_addr(5, 6'h38), d);
    if (d != 0) fail($sformatf("policy CTRL 0x%h after reset", d));
    for (int f = 0; f < 16; f++) begin
      reg_read(pool_addr(f, 6'h10), d);
      if (d != 0) fail($sformatf("pool %0d CONS %0d after reset", f, d));
    end
  endtask

  // MIGRATE outcomes and their side effects
  task automatic case_migrate();
    bit [31:0] st_before, st_after, cons_before, cons_after;
    int cmds;
    int t;
    longint unsigned now = 64'd5_000_000;
    longint unsigned old = now - 2_000_000;
    policy_t v = base_policy;
    set_clock(now, 32'd0);
    for (int f = 0; f < 4; f++) supply(f, 60);
    drain_idle(300);
    t = tier_of(1, old);
    // unchanged tier: nothing taken, nothing sent
    reg_read(pool_addr(t, 6'h18), st_before);
    cmds = rd_cmds;
    migrate(0, 1, 100000, old, 60000, t);
    drain_idle(5);
    reg_read(pool_addr(t, 6'h18), st_after);
    if (st_after != st_before || rd_cmds != cmds)
      fail($sformatf("UNCHANGED changed pool %0d: status 0x%h -> 0x%h", t, st_before, st_after));
    if (prof_busy != 0) fail($sformatf("prof_busy 0x%h after UNCHANGED", prof_busy));
    // tier change from every other tier, released to software
    for (int o = 0; o < 4; o++) begin
      if (o == t) continue;
      migrate(1 + o, 1, 100000, old, 60000, o);
      if (prof_busy != (8'd1 << pol[1].prof[t]))
        fail($sformatf("prof_busy 0x%h while a MIGRATE holds profile %0d", prof_busy, pol[1].prof[t]
             ));
      release_job(1 + o, 0);
      release_sync();
      if (prof_busy != 0) fail($sformatf("prof_busy 0x%h after jrel", prof_busy));
    end
    // a tier change returned by an abort: every buffer back in the store
    reg_read(pool_addr(t, 6'h18), st_before);
    migrate(5, 1, 100000, old, 60000, (t + 1) % 4);
    reg_read(pool_addr(t, 6'h18), st_after);
    if (pool_status_field(st_after, 16) != cfg_k[pol[1].prof[t]] + cfg_m[pol[1].prof[t]])
      fail($sformatf("held %0d after a MIGRATE", pool_status_field(st_after, 16)));
    release_job(5, 1);
    release_sync();
    drain_idle(100);
    reg_read(pool_addr(t, 6'h18), st_after);
    if (st_after != st_before)
      fail($sformatf("pool %0d status 0x%h after the abort, expected 0x%h", t, st_after, st_before
           ));
    // NO_BUFFER without side effects on an empty pool
    v.pool[t] = 4'd5;
    set_policy(20, v);
    setup_pool(5, 8, 64'd1048576);
    supply(5, 2);
    drain_idle(200);
    reg_read(pool_addr(5, 6'h18), st_before);
    reg_read(pool_addr(5, 6'h10), cons_before);
    cmds = rd_cmds;
    migrate(6, 20, 100000, old, 60000, (t + 1) % 4, 2);
    reg_read(pool_addr(5, 6'h18), st_after);
    reg_read(pool_addr(5, 6'h10), cons_after);
    if (st_after != st_before || cons_after != cons_before || rd_cmds != cmds)
      fail($sformatf(
           "NO_BUFFER MIGRATE changed pool 5: status 0x%h -> 0x%h cons %0d -> %0d",
           st_before,
           st_after,
           cons_before,
           cons_after
           ));
    if (prof_busy != 0) fail($sformatf("prof_busy 0x%h after NO_BUFFER", prof_busy));
    // POOL_ERROR on a disabled pool, nothing taken
    reg_write(pool_addr(5, 6'h1C), 32'd0);
    pool_enabled[5] = 0;
    supply(5, 30);
    reg_read(pool_addr(5, 6'h18), st_before);
    migrate(7, 20, 100000, old, 60000, (t + 1) % 4);
    reg_read(pool_addr(5, 6'h18), st_after);
    if (st_after != st_before)
      fail($sformatf("POOL_ERROR MIGRATE changed pool 5: status 0x%h -> 0x%h", st_before, st_after
           ));
    // invalid profile and invalid policy
    v = base_policy;
    v.prof[t] = 3'd7;
    set_policy(21, v);
    migrate(8, 21, 100000, old, 60000, (t + 1) % 4);
    v = base_policy;
    v.valid = 0;
    set_policy(22, v);
    migrate(9, 22, 100000, old, 60000, (t + 1) % 4);
    // a small object takes the replication profile
    migrate(10, 1, 100, old, 120, (t + 1) % 4);
    release_job(10, 0);
    release_sync();
    // the PUT path still answers on tcpl only
    put(11, 1, 100000, old);
    release_job(11, 0);
    release_sync();
    if (mresults.size() != 10) fail($sformatf("%0d mres answers, expected 10", mresults.size()));
  endtask

  // TOO_LARGE compares clen itself with the limit, for every unit code
  task automatic case_mig_too_large();
    policy_t v = base_policy;
    longint unsigned now = 64'd10;
    int job = 0;
    int ks[4] = '{1, 3, 8, 16};
    int pr[4] = '{5, 6, 2, 3};
    longint unsigned sizes[3] = '{64'd1048576, 64'd20480 + 64'd4096 * 3 + 64'd192, 64'd8192};
    set_clock(now, 32'd0);
    for (int f = 0; f < 4; f++) supply(f, 1000);
    drain_idle(300);
    for (int unit = 0; unit < 3; unit++) begin
      for (int ki = 0; ki < 4; ki++) begin
        for (int si = 0; si < 3; si++) begin
          longint unsigned limit;
          longint unsigned tries [4];
          v = base_policy;
          v.thr[0] = 0;
          v.thr[1] = 64'hFFFF_FFFF_FFFF_FFFF;
          v.thr[2] = 64'hFFFF_FFFF_FFFF_FFFF;
          v.thr[3] = 64'hFFFF_FFFF_FFFF_FFFF;
          v.unit[0] = 2'(unit);
          v.prof[0] = 3'(pr[ki]);
          v.pool[0] = 4'(si);
          v.small_len = 0;
          set_policy(9, v);
          if (bufsize[si] != sizes[si]) begin
            reg_write(pool_addr(si, 6'h14), 32'(sizes[si]));
            bufsize[si] = sizes[si];
          end
          limit = fit_limit(sizes[si], unit, ks[ki]);
          // at the limit, one byte and one 64-byte unit past it, and one unit below
          tries = '{limit, limit + 1, limit + 64, limit - 64};
          foreach (tries[i]) begin
            if (tries[i] < 1 || tries[i] > 32'hFFFF_FFFF) continue;
            // len of the limit itself: its worst case does not fit, its clen does
            migrate(job, 9, tries[i], now, tries[i], 2);
            if (live_jobs.exists(job)) release_job(job, 0);
            job = (job + 1) % 16;
          end
          drain_idle(60);
        end
      end
    end
  endtask

  // PUT and MIGRATE admissions waiting together are served alternately
  int arb_kinds[$];
  int arb_both [$];

  always @(posedge clk) begin
    if (rst_n && ((adm_valid && adm_ready) || (madm_valid && madm_ready))) begin
      arb_kinds.push_back(madm_valid && madm_ready);
      arb_both.push_back(adm_valid && madm_valid);
    end
  end

  task automatic drive_put_fields(int n, longint unsigned ctime);
    adm_valid <= 1'b1;
    adm_job <= 4'(n);
    adm_queue <= 6'(n);
    adm_len <= 32'd100000;
    adm_ctime <= ctime;
    adm_policy <= 6'd1;
    adm_sgl <= 64'h7000_0000 + 64'(n) * 64'h100;
    adm_sglcnt <= 16'(n + 1);
    adm_rec <= 64'h9000_0000 + 64'(n) * 64'h140;
  endtask

  task automatic case_mig_arb();
    longint unsigned now = 64'd5_000_000;
    longint unsigned old = now - 2_000_000;
    int t;
    int rounds = 6;
    expect_t ep;
    expect_t em;
    set_clock(now, 32'd0);
    for (int f = 0; f < 4; f++) supply(f, 200);
    drain_idle(300);
    t  = tier_of(1, old);
    ep = model(1, now, old, 100000, -1);
    em = model_mig(1, now, old, 100000, 60000, (t + 1) % 4, -1);
    // both ports are driven from this one process, because in two forked branches the
    // simulator used for coverage dropped the valid of one of them
    begin
      int puts = 0;
      int migs = 0;
      bit put_taken;
      bit mig_taken;
      drive_put_fields(0, old);
      drive_madm_fields(8, 1, 100000, old, 60000, (t + 1) % 4);
      while (puts < rounds || migs < rounds) begin
        @(negedge clk);
        put_taken = adm_valid && adm_ready;
        mig_taken = madm_valid && madm_ready;
        @(posedge clk);
        if (put_taken) begin
          puts++;
          if (puts < rounds) drive_put_fields(puts, old);
          else adm_valid <= 1'b0;
        end
        if (mig_taken) begin
          migs++;
          if (migs < rounds) drive_madm_fields(8 + migs, 1, 100000, old, 60000, (t + 1) % 4);
          else madm_valid <= 1'b0;
        end
      end
    end
    while (wplans.size() < 2 * rounds || hlists.size() < 2 * rounds) @(posedge clk);
    drain_idle(20);
    for (int i = 1; i < arb_kinds.size(); i++)
      if (arb_both[i] && arb_kinds[i] == arb_kinds[i-1])
        fail($sformatf("take %0d: kind %0d served twice while both waited", i, arb_kinds[i]));
    if (arb_kinds.size() != 2 * rounds) fail($sformatf("%0d takes", arb_kinds.size()));
    // plans follow the take order, MIGRATE answers on mres only
    foreach (wplans[i]) begin
      plan_t   w = wplans[i];
      expect_t e = w.mig ? em : ep;
      checks++;
      if (w.mig != arb_kinds[i] || w.tier != e.tier || w.k != e.k || w.m != e.m ||
          w.pool != e.pool || hlists[i].size() != e.k + e.m)
        fail($sformatf(
             "plan %0d: job %0d mig %0d tier %0d k %0d, take kind %0d",
             i,
             w.job,
             w.mig,
             w.tier,
             w.k,
             arb_kinds[i]
             ));
      if (w.rec != (w.mig ? aux_of(w.job) : 64'h9000_0000 + 64'(w.job) * 64'h140))
        fail($sformatf("plan %0d: rec 0x%h", i, w.rec));
      for (int j = 0; j < hlists[i].size(); j++) begin
        if (owner[hlists[i][j]] != -1) fail($sformatf("handle 0x%h given twice", hlists[i][j]));
        owner[hlists[i][j]] = w.job;
      end
      live_jobs[w.job] = e.pool;
    end
    if (splans.size() != rounds || mresults.size() != rounds || tcpl_jobs.size() != 0)
      fail($sformatf(
           "%0d source plans, %0d mres, %0d tcpl", splans.size(), mresults.size(), tcpl_jobs.size()
           ));
    foreach (mresults[i])
      if (mresults[i].status != EN_ST_OK || mresults[i].job != 8 + i)
        fail($sformatf("mres %0d: job %0d status %0d", i, mresults[i].job, mresults[i].status));
    // return the MIGRATE buffers, release the PUT buffers
    for (int n = 0; n < rounds; n++) begin
      release_job(n, 0);
      release_job(8 + n, 1);
    end
    release_sync();
    drain_idle(200);
    begin
      bit [31:0] st;
      reg_read(pool_addr(em.pool, 6'h18), st);
      if (pool_status_field(st, 16) != 0)
        fail($sformatf("pool %0d holds %0d after every jrel", em.pool, pool_status_field(st, 16)));
    end
  endtask

  task automatic case_format();
    policy_t v = base_policy;
    longint unsigned now = 64'h0000_0200_0000_0000;
    longint unsigned ages[4];
    bit [31:0] d;
    int job = 0;
    for (int f = 0; f < 4; f++) supply(f, 200);
    set_clock(now, 32'd0);
    drain_idle(200);

    // format bit kept, other spare bits dropped
    reg_read(pol_addr(9, 6'h2C), d);
    if (d != 32'd0) fail($sformatf("TIER3 of an unwritten page read 0x%h", d));
    reg_write(pol_addr(9, 6'h2C), 32'hFFFF_FFFF);
    reg_read(pol_addr(9, 6'h2C), d);
    if (d != 32'h0000_137F) fail($sformatf("TIER3 written with ones read back 0x%h", d));
    reg_write(pol_addr(9, 6'h2C), 32'h0000_1000);
    reg_read(pol_addr(9, 6'h2C), d);
    if (d != 32'h0000_1000) fail($sformatf("TIER3 written 0x1000 read back 0x%h", d));

    // each tier of two policies with opposite formats, large and small objects
    for (int i = 0; i < 4; i++) ages[i] = v.thr[i];
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < 4; i++) v.fmt[i] = ((i + pass) % 2 == 1);
      set_policy(10 + pass, v);
      for (int i = 0; i < 4; i++) begin
        put(job, 10 + pass, 20000, now - ages[i]);
        release_job(job, 0);
        put(job, 10 + pass, 100, now - ages[i]);
        release_job(job, 0);
        job = (job + 1) % 16;
      end
    end

    // MIGRATE into a tier of each format, and the plan of a later PUT
    for (int pass = 0; pass < 2; pass++) begin
      int t = tier_of(10 + pass, now - ages[2]);
      migrate(job, 10 + pass, 100000, now - ages[2], 60000, (t + 1) % 4);
      release_job(job, 0);
      release_sync();
      job = (job + 1) % 16;
      migrate(job, 10 + pass, 100, now - ages[1], 100, 3);
      release_job(job, 1);
      release_sync();
      job = (job + 1) % 16;
      put(job, 10 + pass, 30000, now - ages[3]);
      release_job(job, 0);
      job = (job + 1) % 16;
    end
    release_sync();

    // a MIGRATE of an archive object is sized by the worst case of its len, not by its clen
    begin
      int t = tier_of(10, now - ages[2]);
      expect_t e = model(10, now, now - ages[2], 100000, -1);
      longint unsigned limit = fit_limit(bufsize[e.pool], e.unit, e.k);
      expect_t e_lz4 = model_mig(10, now, now - ages[2], limit, 1000, (t + 1) % 4, -1, 0);
      expect_t e_arc = model_mig(10, now, now - ages[2], limit, 1000, (t + 1) % 4, -1, 1);
      if (e_lz4.status != EN_ST_OK || e_arc.status != EN_ST_TOO_LARGE)
        fail($sformatf("format sizing case: statuses %0d and %0d", e_lz4.status, e_arc.status));
      migrate(job, 10, limit, now - ages[2], 1000, (t + 1) % 4, -1, 0);
      release_job(job, 1);
      release_sync();
      migrate(job, 10, limit, now - ages[2], 1000, (t + 1) % 4, -1, 1);
      migrate(job, 10, limit - 8 * ((limit + 65535) / 65536), now - ages[2], 1000, (t + 1) % 4,
              -1, 1);
      release_job(job, 1);
      release_sync();
    end
  endtask

  // ---------------------------------------------------------------- run
  string name;

  initial begin
    treg_valid = 0;
    treg_write = 0;
    treg_addr = 0;
    treg_wdata = 0;
    adm_valid = 0;
    adm_job = 0;
    adm_queue = 0;
    adm_len = 0;
    adm_ctime = 0;
    adm_policy = 0;
    adm_sgl = 0;
    adm_sglcnt = 0;
    adm_rec = 0;
    madm_valid = 0;
    madm_job = 0;
    madm_policy = 0;
    madm_len = 0;
    madm_ctime = 0;
    madm_clen = 0;
    madm_tier = 0;
    madm_fmt = 0;
    madm_rec = 0;
    jrel_valid = 0;
    jrel_job = 0;
    jrel_abort = 0;
    prof_cfg_k = 0;
    prof_cfg_m = 0;
    prof_cfg_l = 0;
    prof_cfg_valid = 0;
    rd_dat_valid = 0;
    rd_dat_data = 0;
    rd_dat_bytes = 0;
    rd_dat_eop = 0;
    rd_dat_err = 0;
    rd_cmd_ready = 0;
    if (!$value$plusargs("case=%s", name)) name = "tier_rule";
    if ($test$plusargs("slow")) ready_percent = 70;
    void'($value$plusargs("latency=%d", dma_latency));
    if (name == "reset_access") begin
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      case_reset_access();
    end else begin
      repeat (5) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      common_setup();
      case (name)
        "tier_rule": case_tier_rule();
        "small": case_small();
        "too_large": case_too_large();
        "no_buffer": case_no_buffer();
        "pool_error": case_pool_error();
        "six_puts": case_six_puts();
        "rs16": case_rs16();
        "abort": case_abort();
        "setstall": case_setstall();
        "abort_flood": case_abort_flood();
        "cons_late": case_cons_late();
        "late_fail": case_late_fail();
        "clock": case_clock();
        "migrate": case_migrate();
        "mig_too_large": case_mig_too_large();
        "mig_arb": case_mig_arb();
        "format": case_format();
        default: $fatal(1, "unknown case %s", name);
      endcase
    end
    drain_idle(20);
    if (name != "reset_access" && name != "clock" && checks == 0)
      fail($sformatf("no admission checked"));
    $display("case %s: %0d admissions checked", name, checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

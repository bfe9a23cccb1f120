// covers: REQ-GET-003 REQ-GET-004 REQ-GET-030 REQ-GET-031 REQ-GET-040 REQ-GET-041 REQ-GET-042 REQ-GET-043 REQ-GET-044 REQ-GET-045 REQ-GET-046 REQ-GET-047 REQ-GET-048 REQ-GET-049 REQ-GET-050 REQ-GET-051 REQ-GET-052 REQ-GET-053 REQ-GET-054 REQ-GET-055 REQ-GET-056 REQ-GET-057 REQ-GET-058 REQ-GET-059 REQ-GET-060 REQ-GET-061 REQ-GET-062 REQ-GET-063
module en_get_ctl_tb;

  import tb_expect_pkg::*;

  localparam int WATCHDOG = 4000000;
  localparam longint ERR_BASE = 64'h7000_0000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  int errors = 0;
  int cycles = 0;
  int rate = 80;
  int latency = 40;
  // read data comes latency to latency + jitter cycles after its command, and with no jitter
  // every beat is sent as soon as it is due
  int jitter = 20;
  int perf = 0;
  int serial = 0;
  int early_min = 0;
  int singular_min = 0;
  int solve_delay = 0;
  // stripes that read fewer than k survivors, and completions of the locally repairable run
  int lrc_min = 0;
  int short_stripes = 0, invalid_cpls = 0, unrec_cpls = 0;
  // cycles in which a verify result waited for the early pass of its job
  int wait_min = 0;
  int early_waits = 0;
  int str_first = -1;
  int str_final = 0;
  int overlaps = 0;
  int last_end = -1;
  int cmd_jobs_seen[$];
  string build;

  logic [511:0] mem[longint unsigned];
  logic [15:0] job_err = 16'd0;

  // expectations
  typedef struct {
    int op, job;
    longint rec;
    int number, named;
    longint aux;
    int auxlen, gend_status, rs_corrupt;
    int mstatus, ntier, nprofile, nunit, npool, nk, nm, mdone_ok;
  } job_t;
  typedef struct {
    int job, status, tier, profile, unit, pool;
    longint clen, len, result;
    int any_result, rel;
  } cpl_t;
  typedef struct {
    int last, bytes;
    logic [255:0] data;
  } str_t;
  typedef struct {
    int last, col, word, words;
    logic [255:0] data;
  } col_t;
  typedef struct {int check, profile, erase, surv;} cmd_t;
  typedef struct {
    int rank, last;
    logic [255:0] data;
  } par_t;
  typedef struct {
    int number, profile, erase, surv, rows, words, first, count, ends;
  } alt_t;

  job_t jobs[$];
  cpl_t cpls[$];
  cpl_t cpl_wait[16][$];
  int gjob_exp[$][3];
  str_t strs[$];
  col_t cols[$];
  cmd_t cmds[$];
  par_t pars[$];
  int chks[$];
  longint rpt_addr[$];
  logic [127:0] rpt_data[$];
  int prof_k[8], prof_m[8], prof_l[8];
  logic [63:0] prof_rows[8];
  int gend_of_job[16];
  job_t line_of_job[16];
  longint madm_exp[$][8];
  str_t mobjs[$];
  int mgo_exp[$][2];
  alt_t alt_of[int];
  col_t alt_cols[$];
  int alt_singular[int];
  int cmd_singular[$];

  function automatic int open_hex(string name);
    int fd;
    refuse_digits({build, "/", name});
    fd = $fopen({build, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", build, name);
    return fd;
  endfunction

  // the read loops stop at the first line that does not parse
  function automatic void close_hex(int fd, string name);
    if (!$feof(fd)) $fatal(1, "%s/%s: a line does not parse", build, name);
    $fclose(fd);
  endfunction

  task automatic load_cols(string name, ref col_t columns[$]);
    int fd;
    col_t col;
    fd = open_hex(name);
    while ($fscanf(
        fd, "%h %h %h %h %h\n", col.last, col.col, col.word, col.words, col.data
    ) == 5)
      columns.push_back(col);
    close_hex(fd, name);
  endtask

  task automatic load();
    int fd, n;
    longint a;
    logic [511:0] line;
    job_t j;
    cpl_t c;
    str_t s;
    cmd_t cmd;
    par_t p;
    int g[3];
    longint e[8];
    int v0, v1, v2;
    logic [15:0] s0, s1, s2, s3;
    logic [127:0] r;
    alt_t alt;
    fd = open_hex("mem.hex");
    while ($fscanf(fd, "%h %h\n", a, line) == 2) mem[a] = line;
    close_hex(fd, "mem.hex");
    fd = open_hex("jobs.hex");
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
        j.op,
        j.job,
        j.rec,
        j.number,
        j.named,
        j.aux,
        j.auxlen,
        j.gend_status,
        j.rs_corrupt,
        j.mstatus,
        j.ntier,
        j.nprofile,
        j.nunit,
        j.npool,
        j.nk,
        j.nm,
        j.mdone_ok
    ) == 17)
      jobs.push_back(j);
    close_hex(fd, "jobs.hex");
    fd = open_hex("cpl.hex");
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h %h %h\n",
        c.job,
        c.status,
        c.tier,
        c.profile,
        c.unit,
        c.pool,
        c.clen,
        c.len,
        c.result,
        c.any_result,
        c.rel
    ) == 11)
      cpls.push_back(c);
    close_hex(fd, "cpl.hex");
    fd = open_hex("madm.hex");
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h %h\n", e[0], e[1], e[2], e[3], e[4], e[5], e[6], e[7]
    ) == 8)
      madm_exp.push_back(e);
    close_hex(fd, "madm.hex");
    fd = open_hex("mobj.hex");
    while ($fscanf(fd, "%h %h %h\n", s.last, s.bytes, s.data) == 3) mobjs.push_back(s);
    close_hex(fd, "mobj.hex");
    fd = open_hex("mgo.hex");
    while ($fscanf(fd, "%h %h\n", v0, v1) == 2) mgo_exp.push_back('{v0, v1});
    close_hex(fd, "mgo.hex");
    fd = open_hex("gjob.hex");
    while ($fscanf(fd, "%h %h %h\n", g[0], g[1], g[2]) == 3) gjob_exp.push_back(g);
    close_hex(fd, "gjob.hex");
    fd = open_hex("str.hex");
    while ($fscanf(fd, "%h %h %h\n", s.last, s.bytes, s.data) == 3) strs.push_back(s);
    close_hex(fd, "str.hex");
    load_cols("col.hex", cols);
    fd = open_hex("cmd.hex");
    while ($fscanf(
        fd, "%h %h %h %h\n", cmd.check, cmd.profile, cmd.erase, cmd.surv
    ) == 4)
      cmds.push_back(cmd);
    close_hex(fd, "cmd.hex");
    fd = open_hex("par.hex");
    while ($fscanf(fd, "%h %h %h\n", p.rank, p.last, p.data) == 3) pars.push_back(p);
    close_hex(fd, "par.hex");
    fd = open_hex("chk.hex");
    while ($fscanf(fd, "%h\n", v0) == 1) chks.push_back(v0);
    close_hex(fd, "chk.hex");
    fd = open_hex("rpt.hex");
    while ($fscanf(
        fd, "%h %h\n", a, r
    ) == 2) begin
      rpt_addr.push_back(a);
      rpt_data.push_back(r);
    end
    close_hex(fd, "rpt.hex");
    fd = open_hex("alt.hex");
    while ($fscanf(
        fd,
        "%h %h %h %h %h %h %h %h %h\n",
        alt.number,
        alt.profile,
        alt.erase,
        alt.surv,
        alt.rows,
        alt.words,
        alt.first,
        alt.count,
        alt.ends
    ) == 9)
      alt_of[alt.number] = alt;
    close_hex(fd, "alt.hex");
    load_cols("altcol.hex", alt_cols);
    fd = open_hex("altsing.hex");
    while ($fscanf(fd, "%h %h\n", v0, v1) == 2) alt_singular[v0] = v1;
    close_hex(fd, "altsing.hex");
    fd = open_hex("cmdsing.hex");
    while ($fscanf(fd, "%h\n", v0) == 1) cmd_singular.push_back(v0);
    close_hex(fd, "cmdsing.hex");
    fd = open_hex("prof.hex");
    n  = 0;
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h\n", v0, v1, v2, s0, s1, s2, s3
    ) == 7) begin
      prof_k[n]    = v0;
      prof_m[n]    = v1;
      prof_l[n]    = v2;
      prof_rows[n] = {s3, s2, s1, s0};
      n++;
    end
    close_hex(fd, "prof.hex");
    if (jobs.size() == 0 || cpls.size() == 0) $fatal(1, "%s: no jobs or no expected completions", build);
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // dut ports
  logic gadm_valid, gadm_ready;
  logic [3:0] gadm_job;
  logic [5:0] gadm_queue;
  logic [7:0] gadm_op;
  logic [63:0] gadm_rec, gadm_sgl, gadm_aux;
  logic [15:0] gadm_sglcnt;
  logic [19:0] gadm_erase;
  logic [31:0] gadm_auxlen;
  logic gcpl_valid, gcpl_ready, gcpl_rel;
  logic [3:0] gcpl_job;
  logic [7:0] gcpl_status;
  logic [1:0] gcpl_tier, gcpl_unit;
  logic [2:0] gcpl_profile;
  logic [3:0] gcpl_pool;
  logic [31:0] gcpl_clen, gcpl_len;
  logic [63:0] gcpl_result;
  logic [ 7:0] gprof_busy;
  logic [39:0] prof_cfg_k;
  logic [23:0] prof_cfg_m;
  logic [23:0] prof_cfg_l;
  logic [511:0] prof_support;
  logic [ 7:0] prof_cfg_valid;
  logic dec_busy, enc_borrow;
  logic dec_cmd_valid, dec_cmd_ready, dec_cmd_check;
  logic [ 2:0] dec_cmd_profile;
  logic [15:0] dec_cmd_erase;
  logic [19:0] dec_cmd_surv;
  logic dec_dat_valid, dec_dat_ready, dec_dat_last;
  logic [255:0] dec_dat_data;
  logic [  4:0] dec_dat_col;
  logic [  8:0] dec_dat_word;
  logic [  9:0] dec_dat_words;
  logic dec_par_valid, dec_par_ready, dec_par_last;
  logic [255:0] dec_par_data;
  logic [  1:0] dec_par_row;
  logic dec_chk_valid, dec_chk_ready;
  logic [3:0] dec_chk_bad;
  logic dec_solve_valid;
  logic dec_singular;
  logic madm_valid, madm_ready, mres_valid, mres_ready, mobj_valid, mobj_ready, mobj_last;
  logic [3:0] madm_job, mres_job, mobj_job, mres_pool;
  logic [5:0] madm_policy, mobj_bytes;
  logic [31:0] madm_len, madm_clen, mobj_clen;
  logic [63:0] madm_ctime, madm_rec;
  logic [1:0] madm_tier, mres_tier, mres_unit;
  logic madm_fmt;
  logic [7:0] mres_status;
  logic [2:0] mres_profile, mres_m;
  logic [  4:0] mres_k;
  logic [255:0] mobj_data;
  logic mgo_valid, mgo_ready, mgo_ok, mdone_valid, mdone_ready, mdone_ok, mig_busy;
  logic [3:0] mgo_job, mdone_job;
  logic [31:0] mdone_clen;
  logic cmd_valid[4], cmd_ready[4], cmd_tagged[4], cmd_eop[4];
  logic [63:0] cmd_addr[4];
  logic [23:0] cmd_len [4];
  logic [ 3:0] cmd_job [4];
  logic dat_valid[4], dat_eop[4], dat_err[4], credit[4];
  logic [511:0] dat_data [4];
  logic [  6:0] dat_bytes[4];
  logic rpt_cmd_valid, rpt_cmd_ready, rpt_cmd_tagged, rpt_dat_valid, rpt_dat_ready, rpt_dat_last;
  logic [ 63:0] rpt_cmd_addr;
  logic [ 12:0] rpt_cmd_len;
  logic [  3:0] rpt_cmd_job;
  logic [255:0] rpt_dat_data;
  logic rpt_done_valid, rpt_done_err;
  logic gjob_valid, gjob_ready, gstr_valid, gstr_ready, gstr_last, gend_valid, gend_ready;
  logic [3:0] gjob_job, gend_job;
  logic [63:0] gjob_sgl;
  logic [15:0] gjob_sglcnt;
  logic [31:0] gjob_len;
  logic [255:0] gstr_data;
  logic [  5:0] gstr_bytes;
  logic [  7:0] gend_status;

  en_get_ctl u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .gadm_valid     (gadm_valid),
      .gadm_ready     (gadm_ready),
      .gadm_job       (gadm_job),
      .gadm_queue     (gadm_queue),
      .gadm_op        (gadm_op),
      .gadm_rec       (gadm_rec),
      .gadm_sgl       (gadm_sgl),
      .gadm_sglcnt    (gadm_sglcnt),
      .gadm_erase     (gadm_erase),
      .gadm_aux       (gadm_aux),
      .gadm_auxlen    (gadm_auxlen),
      .gcpl_valid     (gcpl_valid),
      .gcpl_ready     (gcpl_ready),
      .gcpl_job       (gcpl_job),
      .gcpl_status    (gcpl_status),
      .gcpl_tier      (gcpl_tier),
      .gcpl_profile   (gcpl_profile),
      .gcpl_unit      (gcpl_unit),
      .gcpl_pool      (gcpl_pool),
      .gcpl_clen      (gcpl_clen),
      .gcpl_len       (gcpl_len),
      .gcpl_result    (gcpl_result),
      .gcpl_rel       (gcpl_rel),
      .gprof_busy     (gprof_busy),
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_cfg_l     (prof_cfg_l),
      .prof_cfg_valid (prof_cfg_valid),
      .prof_support   (prof_support),
      .dec_busy       (dec_busy),
      .enc_borrow     (enc_borrow),
      .dec_cmd_valid  (dec_cmd_valid),
      .dec_cmd_ready  (dec_cmd_ready),
      .dec_cmd_check  (dec_cmd_check),
      .dec_cmd_profile(dec_cmd_profile),
      .dec_cmd_erase  (dec_cmd_erase),
      .dec_cmd_surv   (dec_cmd_surv),
      .dec_dat_valid  (dec_dat_valid),
      .dec_dat_ready  (dec_dat_ready),
      .dec_dat_data   (dec_dat_data),
      .dec_dat_col    (dec_dat_col),
      .dec_dat_word   (dec_dat_word),
      .dec_dat_last   (dec_dat_last),
      .dec_dat_words  (dec_dat_words),
      .dec_par_valid  (dec_par_valid),
      .dec_par_ready  (dec_par_ready),
      .dec_par_data   (dec_par_data),
      .dec_par_row    (dec_par_row),
      .dec_par_last   (dec_par_last),
      .dec_chk_valid  (dec_chk_valid),
      .dec_chk_ready  (dec_chk_ready),
      .dec_chk_bad    (dec_chk_bad),
      .dec_solve_valid(dec_solve_valid),
      .dec_singular   (dec_singular),
      .madm_valid     (madm_valid),
      .madm_ready     (madm_ready),
      .madm_job       (madm_job),
      .madm_policy    (madm_policy),
      .madm_len       (madm_len),
      .madm_ctime     (madm_ctime),
      .madm_clen      (madm_clen),
      .madm_tier      (madm_tier),
      .madm_fmt       (madm_fmt),
      .madm_rec       (madm_rec),
      .mres_valid     (mres_valid),
      .mres_ready     (mres_ready),
      .mres_job       (mres_job),
      .mres_status    (mres_status),
      .mres_tier      (mres_tier),
      .mres_profile   (mres_profile),
      .mres_unit      (mres_unit),
      .mres_pool      (mres_pool),
      .mres_k         (mres_k),
      .mres_m         (mres_m),
      .mobj_valid     (mobj_valid),
      .mobj_ready     (mobj_ready),
      .mobj_data      (mobj_data),
      .mobj_bytes     (mobj_bytes),
      .mobj_last      (mobj_last),
      .mobj_job       (mobj_job),
      .mobj_clen      (mobj_clen),
      .mgo_valid      (mgo_valid),
      .mgo_ready      (mgo_ready),
      .mgo_job        (mgo_job),
      .mgo_ok         (mgo_ok),
      .mdone_valid    (mdone_valid),
      .mdone_ready    (mdone_ready),
      .mdone_job      (mdone_job),
      .mdone_ok       (mdone_ok),
      .mdone_clen     (mdone_clen),
      .mig_busy       (mig_busy),
      .rec_cmd_valid  (cmd_valid[0]),
      .rec_cmd_ready  (cmd_ready[0]),
      .rec_cmd_addr   (cmd_addr[0]),
      .rec_cmd_len    (cmd_len[0]),
      .rec_cmd_job    (cmd_job[0]),
      .rec_cmd_tagged (cmd_tagged[0]),
      .rec_cmd_eop    (cmd_eop[0]),
      .rec_dat_valid  (dat_valid[0]),
      .rec_dat_data   (dat_data[0]),
      .rec_dat_bytes  (dat_bytes[0]),
      .rec_dat_eop    (dat_eop[0]),
      .rec_dat_err    (dat_err[0]),
      .rec_credit     (credit[0]),
      .ver_cmd_valid  (cmd_valid[1]),
      .ver_cmd_ready  (cmd_ready[1]),
      .ver_cmd_addr   (cmd_addr[1]),
      .ver_cmd_len    (cmd_len[1]),
      .ver_cmd_job    (cmd_job[1]),
      .ver_cmd_tagged (cmd_tagged[1]),
      .ver_cmd_eop    (cmd_eop[1]),
      .ver_dat_valid  (dat_valid[1]),
      .ver_dat_data   (dat_data[1]),
      .ver_dat_bytes  (dat_bytes[1]),
      .ver_dat_eop    (dat_eop[1]),
      .ver_dat_err    (dat_err[1]),
      .ver_credit     (credit[1]),
      .pha_cmd_valid  (cmd_valid[2]),
      .pha_cmd_ready  (cmd_ready[2]),
      .pha_cmd_addr   (cmd_addr[2]),
      .pha_cmd_len    (cmd_len[2]),
      .pha_cmd_job    (cmd_job[2]),
      .pha_cmd_tagged (cmd_tagged[2]),
      .pha_cmd_eop    (cmd_eop[2]),
      .pha_dat_valid  (dat_valid[2]),
      .pha_dat_data   (dat_data[2]),
      .pha_dat_bytes  (dat_bytes[2]),
      .pha_dat_eop    (dat_eop[2]),
      .pha_dat_err    (dat_err[2]),
      .pha_credit     (credit[2]),
      .phb_cmd_valid  (cmd_valid[3]),
      .phb_cmd_ready  (cmd_ready[3]),
      .phb_cmd_addr   (cmd_addr[3]),
      .phb_cmd_len    (cmd_len[3]),
      .phb_cmd_job    (cmd_job[3]),
      .phb_cmd_tagged (cmd_tagged[3]),
      .phb_cmd_eop    (cmd_eop[3]),
      .phb_dat_valid  (dat_valid[3]),
      .phb_dat_data   (dat_data[3]),
      .phb_dat_bytes  (dat_bytes[3]),
      .phb_dat_eop    (dat_eop[3]),
      .phb_dat_err    (dat_err[3]),
      .phb_credit     (credit[3]),
      .rpt_cmd_valid  (rpt_cmd_valid),
      .rpt_cmd_ready  (rpt_cmd_ready),
      .rpt_cmd_addr   (rpt_cmd_addr),
      .rpt_cmd_len    (rpt_cmd_len),
      .rpt_cmd_job    (rpt_cmd_job),
      .rpt_cmd_tagged (rpt_cmd_tagged),
      .rpt_dat_valid  (rpt_dat_valid),
      .rpt_dat_ready  (rpt_dat_ready),
      .rpt_dat_data   (rpt_dat_data),
      .rpt_dat_last   (rpt_dat_last),
      .rpt_done_valid (rpt_done_valid),
      .rpt_done_err   (rpt_done_err),
      .gjob_valid     (gjob_valid),
      .gjob_ready     (gjob_ready),
      .gjob_job       (gjob_job),
      .gjob_sgl       (gjob_sgl),
      .gjob_sglcnt    (gjob_sglcnt),
      .gjob_len       (gjob_len),
      .gstr_valid     (gstr_valid),
      .gstr_ready     (gstr_ready),
      .gstr_data      (gstr_data),
      .gstr_bytes     (gstr_bytes),
      .gstr_last      (gstr_last),
      .gend_valid     (gend_valid),
      .gend_ready     (gend_ready),
      .gend_job       (gend_job),
      .gend_status    (gend_status),
      .job_err        (job_err)
  );

  // profile configuration of en_rs
  always_comb begin
    for (int p = 0; p < 8; p++) begin
      prof_cfg_k[p*5+:5] = prof_k[p][4:0];
      prof_cfg_m[p*3+:3] = prof_m[p][2:0];
      prof_cfg_l[p*3+:3] = prof_l[p][2:0];
      prof_cfg_valid[p]  = prof_k[p] >= 1 && prof_k[p] <= 16 && prof_m[p] <= 4 &&
          prof_l[p] <= prof_m[p];
      prof_support[p*64+:64] = prof_rows[p];
    end
  end

  // migrate side of en_tier and en_stripe
  int madm_index = 0, mobj_index = 0, mgo_index = 0;
  int mres_q[$];
  int mres_due[$];
  int mdone_q[$][2];
  int mdone_due[$];
  int mobj_count[16];
  int mig_clen[16];

  always @(posedge clk) begin
    if (!rst_n) begin
      madm_ready  <= 1'b0;
      mres_valid  <= 1'b0;
      mobj_ready  <= 1'b0;
      mgo_ready   <= 1'b0;
      mdone_valid <= 1'b0;
    end else begin
      madm_ready <= chance(rate);
      mobj_ready <= chance(rate);
      mgo_ready  <= chance(rate);

      if (madm_valid && madm_ready) begin
        if (madm_index >= madm_exp.size() || madm_job !== madm_exp[madm_index][0][3:0] ||
            madm_policy !== madm_exp[madm_index][1][5:0] ||
            madm_len !== madm_exp[madm_index][2][31:0] ||
            madm_ctime !== madm_exp[madm_index][3] ||
            madm_clen !== madm_exp[madm_index][4][31:0] ||
            madm_tier !== madm_exp[madm_index][5][1:0] || madm_rec !== madm_exp[madm_index][6] ||
            madm_fmt !== madm_exp[madm_index][7][0])
        begin
          $error("madm %0d of job %0d differs", madm_index, madm_job);
          errors++;
        end
        madm_index++;
        mres_q.push_back(madm_job);
        mres_due.push_back(cycles + $urandom_range(3, 30));
      end
      if (mres_valid && mres_ready) mres_valid <= 1'b0;
      if ((!mres_valid || mres_ready) && mres_q.size() != 0 && mres_due[0] <= cycles) begin
        job_t l;
        int   jb;
        jb = mres_q.pop_front();
        void'(mres_due.pop_front());
        l = line_of_job[jb];
        mres_valid   <= 1'b1;
        mres_job     <= jb[3:0];
        mres_status  <= l.mstatus[7:0];
        mres_tier    <= l.ntier[1:0];
        mres_profile <= l.nprofile[2:0];
        mres_unit    <= l.nunit[1:0];
        mres_pool    <= l.npool[3:0];
        mres_k       <= l.nk[4:0];
        mres_m       <= l.nm[2:0];
      end

      if (mobj_valid && mobj_ready) begin
        str_t e;
        logic [255:0] mask;
        if (mobj_index >= mobjs.size()) begin
          $error("unexpected mobj word");
          errors++;
        end else begin
          e = mobjs[mobj_index];
          mask = e.bytes == 32 ? '1 : (256'd1 << (8 * e.bytes)) - 1;
          if ((mobj_data & mask) !== (e.data & mask) || mobj_bytes !== e.bytes[5:0] ||
              mobj_last !== e.last[0] || !line_of_job[mobj_job].op[1] ||
              mobj_last && mobj_clen !== 32'(mobj_count[mobj_job] + e.bytes)) begin
            $error("mobj %0d: job %0d bytes %0d last %0d differs", mobj_index, mobj_job,
                   mobj_bytes, mobj_last);
            errors++;
          end
        end
        mobj_index++;
        mobj_count[mobj_job] += int'(mobj_bytes);
        if (mobj_last) begin
          mig_clen[mobj_job]   = mobj_count[mobj_job];
          mobj_count[mobj_job] = 0;
        end
      end

      if (mgo_valid && mgo_ready) begin
        if (mgo_index >= mgo_exp.size() || mgo_job !== mgo_exp[mgo_index][0][3:0] ||
            mgo_ok !== mgo_exp[mgo_index][1][0]) begin
          $error("mgo %0d: job %0d ok %0d differs", mgo_index, mgo_job, mgo_ok);
          errors++;
        end
        mgo_index++;
        mdone_q.push_back('{mgo_job, mgo_ok && line_of_job[mgo_job].mdone_ok});
        mdone_due.push_back(cycles + $urandom_range(5, 60));
      end
      mdone_valid <= 1'b0;
      if (mdone_q.size() != 0 && mdone_due[0] <= cycles) begin
        int d[2];
        // read before the pop, because the simulator used for coverage drops the second element
        // of an array popped whole
        d = mdone_q[0];
        void'(mdone_q.pop_front());
        void'(mdone_due.pop_front());
        // a failed shard or record write marks the job in en_dma
        if (!line_of_job[d[0]].mdone_ok) job_err[d[0]] <= 1'b1;
        mdone_valid <= 1'b1;
        mdone_job   <= d[0][3:0];
        mdone_ok    <= d[1][0];
        mdone_clen  <= 32'(mig_clen[d[0]] + 4096 + 64 * d[0]);
      end
    end
  end

  // requests
  int busy_job[16];
  int job_reads[16];
  int next_job = 0;
  int cpl_count = 0;

  initial begin
    gadm_valid = 1'b0;
    gadm_queue = 6'd0;
    @(posedge rst_n);
    while (next_job < jobs.size()) begin
      job_t j;
      j = jobs[next_job];
      @(posedge clk);
      if (busy_job[j.job] || !chance(rate)) continue;
      if (serial != 0 && cpl_count != next_job) continue;
      busy_job[j.job] = 1;
      // reads that the job may make: 0 none, 1 record, 2 record and verify, 3 all
      job_reads[j.job] = j.op == 3 && j.aux[5:0] != 0 || j.rec[5:0] != 0 ? 0 :
          cpls[next_job].status == 1 ? 1 :
          cpls[next_job].status == 6 && !alt_of.exists(j.number) ||
          j.op == 3 && j.mstatus != 0 ? 2 : 3;
      cpl_wait[j.job].push_back(cpls[next_job]);
      gend_of_job[j.job] = j.gend_status;
      line_of_job[j.job] = j;
      job_err[j.job] <= 1'b0;
      gadm_valid     <= 1'b1;
      gadm_job       <= j.job[3:0];
      gadm_op        <= j.op[7:0];
      gadm_rec       <= j.rec;
      gadm_sgl       <= 64'(j.number);
      gadm_sglcnt    <= 16'(j.number + 1);
      gadm_erase     <= j.named[19:0];
      gadm_aux       <= j.aux;
      gadm_auxlen    <= j.auxlen;
      @(posedge clk);
      while (!gadm_ready) @(posedge clk);
      gadm_valid <= 1'b0;
      next_job++;
    end
  end

  // read clients against the memory image
  localparam int CREDITS[4] = '{8, 160, 128, 128};

  typedef struct {
    longint addr;
    int due, eop, job;
  } beat_t;

  beat_t beat_q[4][$];
  int credit_left[4];

  for (genvar c = 0; c < 4; c++) begin : g_rd
    assign dat_bytes[c] = 7'd64;
    initial dat_valid[c] = 1'b0;
    always @(posedge clk) begin
      cmd_ready[c] <= chance(rate);
      dat_valid[c] <= 1'b0;
      if (!rst_n) begin
        credit_left[c] = CREDITS[c];
      end else begin
        if (credit[c]) credit_left[c]++;
        if (cmd_valid[c] && cmd_ready[c]) begin
          int beats;
          if ((c == 0 ? 1 : c == 1 ? 2 : 3) > job_reads[cmd_job[c]]) begin
            $error("client %0d read for job %0d, which must not read there", c, cmd_job[c]);
            errors++;
          end
          if (cmd_addr[c][5:0] != 0 || cmd_len[c][5:0] != 0 || cmd_len[c] == 0) begin
            $error("client %0d command at %h of %0d bytes is not whole beats", c, cmd_addr[c],
                   cmd_len[c]);
            errors++;
          end
          if (!cmd_tagged[c] || !cmd_eop[c]) begin
            $error("client %0d command not tagged or without eop", c);
            errors++;
          end
          beats = cmd_len[c] / 64;
          for (int b = 0; b < beats; b++) begin
            beat_t t;
            t.addr = cmd_addr[c] + 64 * b;
            t.due  = cycles + latency + $urandom_range(jitter);
            t.eop  = b == beats - 1;
            t.job  = cmd_job[c];
            beat_q[c].push_back(t);
          end
        end
        if (beat_q[c].size() != 0 && beat_q[c][0].due <= cycles && credit_left[c] > 0 &&
            (jitter == 0 || chance(90))) begin
          beat_t t;
          t = beat_q[c].pop_front();
          credit_left[c]--;
          dat_valid[c] <= 1'b1;
          dat_eop[c]   <= t.eop;
          if (t.addr >= ERR_BASE && t.addr < ERR_BASE + 64'h1000_0000) begin
            dat_err[c]     <= 1'b1;
            dat_data[c]    <= '0;
            job_err[t.job] <= 1'b1;
          end else begin
            dat_err[c]  <= 1'b0;
            dat_data[c] <= mem.exists(t.addr) ? mem[t.addr] : '0;
          end
        end
        if (credit_left[c] < 0 || credit_left[c] > CREDITS[c]) begin
          $error("client %0d credit count %0d out of range", c, credit_left[c]);
          errors++;
        end
      end
    end
  end

  // rebuild and check role
  int cmd_index = 0, col_index = 0, par_index = 0, chk_index = 0;
  int pending = 0;
  cmd_t cur_cmd;
  par_t par_q[$];
  int chk_q[$];
  int par_left[$];
  logic stripe_open = 1'b0;

  // the first dec_cmd after phase a starts a job early is that job's stripe 0 on the named
  // erasures, and it is stale when the job's final erasure set differs or the job ends early
  int early_number = -1;
  logic early_seen = 1'b0;
  int early_starts = 0, stale_stripes = 0, restarts_before_verify = 0, stale_aborts = 0;
  logic alt_open = 1'b0;
  alt_t cur_alt;
  int alt_word = 0;

  // setup result of the stand-in en_rs, solve_delay cycles after the command or at once
  int solve_wait = 0;
  logic solve_flag = 1'b0;
  int stale_singular = 0, kept_singular = 0, fresh_singular = 0, singular_cpls = 0;
  logic after_alt = 1'b0;

  always @(posedge clk) begin
    early_seen <= rst_n && u_dut.pha_early;
    if (rst_n && u_dut.ver_done_valid && !u_dut.fin_idle && u_dut.fin_early) early_waits++;
    if (!rst_n) begin
      enc_borrow    <= 1'b0;
      dec_cmd_ready <= 1'b0;
      dec_dat_ready <= 1'b0;
      dec_par_valid <= 1'b0;
      dec_chk_valid <= 1'b0;
      dec_solve_valid <= 1'b0;
      dec_singular <= 1'b0;
    end else begin
      // an early start is noted ahead of the command handling below, in the same process
      if (u_dut.pha_early && !early_seen) begin
        early_number = line_of_job[u_dut.pha_cmd_job].number;
        early_starts++;
      end
      dec_solve_valid <= 1'b0;
      dec_singular    <= 1'b0;
      if (solve_wait > 0) begin
        solve_wait--;
        if (solve_wait == 0) begin
          dec_solve_valid <= 1'b1;
          dec_singular    <= solve_flag;
        end
      end
      if (!dec_busy) begin
        if (chance(3)) enc_borrow <= !enc_borrow;
      end else if (enc_borrow && chance(10)) begin
        enc_borrow <= 1'b0;
      end
      dec_cmd_ready <= pending < 2 && !stripe_open && solve_wait == 0 && chance(rate);
      dec_dat_ready <= chance(rate);

      if (dec_cmd_valid && dec_cmd_ready && early_number >= 0 && alt_of.exists(early_number))
      begin
        cur_alt = alt_of[early_number];
        if (dec_cmd_check !== 1'b0 || dec_cmd_profile !== cur_alt.profile[2:0] ||
            dec_cmd_erase !== cur_alt.erase[15:0] || dec_cmd_surv !== cur_alt.surv[19:0]) begin
          $error("early dec_cmd of object %0d: profile %0d erase %h surv %h, expected %0d %h %h",
                 cur_alt.number, dec_cmd_profile, dec_cmd_erase, dec_cmd_surv, cur_alt.profile,
                 cur_alt.erase, cur_alt.surv);
          errors++;
        end
        stale_stripes++;
        solve_flag = alt_singular.exists(cur_alt.number) && alt_singular[cur_alt.number] != 0;
        if (solve_flag) stale_singular++;
        after_alt = !solve_flag;
        if (!cur_alt.ends && !u_dut.ver_start_ready) restarts_before_verify++;
        if (cur_alt.ends) stale_aborts++;
        early_number = -1;
        alt_open = 1'b1;
        alt_word = 0;
        pending++;
        stripe_open = 1'b1;
      end else if (dec_cmd_valid && dec_cmd_ready) begin
        cmd_t e;
        logic was_early;
        was_early = early_number >= 0;
        early_number = -1;
        if (cmd_index >= cmds.size()) begin
          $error("unexpected dec_cmd");
          errors++;
        end else begin
          e = cmds[cmd_index];
          if (dec_cmd_check !== e.check[0] || dec_cmd_profile !== e.profile[2:0] ||
              dec_cmd_erase !== e.erase[15:0] || dec_cmd_surv !== e.surv[19:0]) begin
            $error("dec_cmd %0d: check %0d profile %0d erase %h surv %h, expected %0d %0d %h %h",
                   cmd_index, dec_cmd_check, dec_cmd_profile, dec_cmd_erase, dec_cmd_surv, e.check,
                   e.profile, e.erase, e.surv);
            errors++;
          end
          cur_cmd = e;
          if (!e.check && $countones(dec_cmd_surv) < prof_k[dec_cmd_profile]) short_stripes++;
          solve_flag = cmd_index < cmd_singular.size() && cmd_singular[cmd_index] != 0;
          if (solve_flag && was_early) kept_singular++;
          if (solve_flag && after_alt) fresh_singular++;
        end
        after_alt = 1'b0;
        if (perf != 0 && cmd_index % (cmds.size() / jobs.size()) == 0 && cmd_index != 0 &&
            cur_gjob >= 0)
          overlaps++;
        cmd_index++;
        pending++;
        stripe_open = 1'b1;
      end
      if (dec_cmd_valid && dec_cmd_ready) begin
        if (solve_delay == 0) begin
          dec_solve_valid <= 1'b1;
          dec_singular    <= solve_flag;
        end else begin
          solve_wait = solve_delay;
        end
      end

      if (dec_dat_valid && dec_dat_ready && alt_open) begin
        col_t e;
        e = alt_word < cur_alt.count ? alt_cols[cur_alt.first+alt_word] : '{default: 0};
        if (alt_word >= cur_alt.count || dec_dat_data !== e.data || dec_dat_col !== e.col[4:0] ||
            dec_dat_word !== e.word[8:0] || dec_dat_last !== e.last[0] ||
            dec_dat_words !== e.words[9:0]) begin
          $error("early dec_dat %0d of object %0d: col %0d word %0d last %0d, expected %0d %0d %0d",
                 alt_word, cur_alt.number, dec_dat_col, dec_dat_word, dec_dat_last, e.col, e.word,
                 e.last);
          errors++;
        end
        alt_word++;
        if (dec_dat_last) begin
          // rows of a stale stripe must be dropped, so they carry a pattern that never checks
          alt_open = 1'b0;
          stripe_open = 1'b0;
          for (int r = 0; r < cur_alt.rows; r++)
          for (int w = 0; w < cur_alt.words; w++)
          par_q.push_back('{r, w == cur_alt.words - 1, {8{32'hDEAD_BEEF}}});
          par_left.push_back(cur_alt.rows * cur_alt.words);
        end
      end else if (dec_dat_valid && dec_dat_ready) begin
        col_t e;
        if (!stripe_open) begin
          $error("dec_dat word before its dec_cmd");
          errors++;
        end
        if (col_index >= cols.size()) begin
          $error("unexpected dec_dat word");
          errors++;
        end else begin
          e = cols[col_index];
          if (dec_dat_data !== e.data || dec_dat_col !== e.col[4:0] ||
              dec_dat_word !== e.word[8:0] || dec_dat_last !== e.last[0] ||
              dec_dat_words !== e.words[9:0]) begin
            $error("dec_dat %0d: col %0d word %0d last %0d words %0d, expected %0d %0d %0d %0d%s",
                   col_index, dec_dat_col, dec_dat_word, dec_dat_last, dec_dat_words, e.col,
                   e.word, e.last, e.words, dec_dat_data !== e.data ? " (data differs)" : "");
            errors++;
          end
          if (e.last) begin
            stripe_open = 1'b0;
            if (cur_cmd.check) begin
              chk_q.push_back(chks[chk_index++]);
            end else begin
              int rows;
              rows = $countones(cur_cmd.erase);
              for (int w = 0; w < rows * e.words; w++) par_q.push_back(pars[par_index++]);
              par_left.push_back(rows * e.words);
            end
          end
        end
        col_index++;
      end

      if (dec_par_valid && dec_par_ready) begin
        void'(par_q.pop_front());
        par_left[0]--;
        if (par_left[0] == 0) begin
          void'(par_left.pop_front());
          pending--;
        end
      end
      if (dec_chk_valid && dec_chk_ready) begin
        void'(chk_q.pop_front());
        pending--;
      end
      if (!dec_par_valid || dec_par_ready) begin
        dec_par_valid <= 1'b0;
        if (par_q.size() != 0 && chance(rate)) begin
          dec_par_valid <= 1'b1;
          dec_par_data  <= par_q[0].data;
          dec_par_row   <= par_q[0].rank[1:0];
          dec_par_last  <= par_q[0].last[0];
        end
      end
      if (!dec_chk_valid || dec_chk_ready) begin
        dec_chk_valid <= 1'b0;
        if (chk_q.size() != 0 && chance(rate)) begin
          dec_chk_valid <= 1'b1;
          dec_chk_bad   <= chk_q[0][3:0];
        end
      end
    end
  end

  // output part
  int gjob_index = 0, str_index = 0, rpt_index = 0;
  int cur_gjob = -1;
  int gend_q[$];
  int gend_due[$];
  longint rpt_cmd_q[$];
  logic [127:0] rpt_dat_q[$];
  int rpt_done_due[$];
  bit rpt_done_bad[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      gjob_ready     <= 1'b0;
      gstr_ready     <= 1'b0;
      gend_valid     <= 1'b0;
      rpt_cmd_ready  <= 1'b0;
      rpt_dat_ready  <= 1'b0;
      rpt_done_valid <= 1'b0;
      gcpl_ready     <= 1'b0;
    end else begin
      gjob_ready    <= cur_gjob < 0 && chance(rate);
      gstr_ready    <= chance(rate);
      rpt_cmd_ready <= chance(rate);
      rpt_dat_ready <= chance(rate);
      gcpl_ready    <= chance(rate);

      if (gjob_valid && gjob_ready) begin
        if (gjob_index >= gjob_exp.size() ||
            gjob_job !== gjob_exp[gjob_index][0][3:0] ||
            gjob_sgl !== 64'(gjob_exp[gjob_index][1]) ||
            gjob_sglcnt !== 16'(gjob_exp[gjob_index][1] + 1) ||
            gjob_len !== 32'(gjob_exp[gjob_index][2])) begin
          $error("gjob %0d: job %0d len %0d differs", gjob_index, gjob_job, gjob_len);
          errors++;
        end
        cur_gjob = gjob_job;
        gjob_index++;
      end

      if (gstr_valid && gstr_ready) begin
        str_t e;
        logic [255:0] mask;
        if (cur_gjob < 0 || str_index >= strs.size()) begin
          $error("gstr word outside a job");
          errors++;
        end else begin
          e = strs[str_index];
          mask = e.bytes == 32 ? '1 : (256'd1 << (8 * e.bytes)) - 1;
          if ((gstr_data & mask) !== (e.data & mask) || gstr_bytes !== e.bytes[5:0] ||
              gstr_last !== e.last[0]) begin
            $error("gstr %0d: bytes %0d last %0d, expected %0d %0d%s", str_index, gstr_bytes,
                   gstr_last, e.bytes, e.last,
                   (gstr_data & mask) !== (e.data & mask) ? " (data differs)" : "");
            errors++;
          end
          if (str_first < 0) str_first = cycles;
          str_final = cycles;
          if (gstr_last) begin
            last_end = cycles;
            gend_q.push_back(cur_gjob);
            gend_due.push_back(cycles + $urandom_range(5, 60));
            cur_gjob = -1;
          end
        end
        str_index++;
      end

      gend_valid <= 1'b0;
      if (gend_q.size() != 0 && gend_due[0] <= cycles) begin
        int j;
        j = gend_q.pop_front();
        void'(gend_due.pop_front());
        gend_valid  <= 1'b1;
        gend_job    <= j[3:0];
        gend_status <= gend_of_job[j][7:0];
      end

      if (rpt_cmd_valid && rpt_cmd_ready) begin
        if (rpt_cmd_len != 13'd16 || !rpt_cmd_tagged) begin
          $error("report command of %0d bytes", rpt_cmd_len);
          errors++;
        end
        rpt_cmd_q.push_back(rpt_cmd_addr);
      end
      if (rpt_dat_valid && rpt_dat_ready) begin
        if (!rpt_dat_last) begin
          $error("report word without last");
          errors++;
        end
        rpt_dat_q.push_back(rpt_dat_data[127:0]);
      end
      if (rpt_cmd_q.size() != 0 && rpt_dat_q.size() != 0) begin
        longint a;
        logic [127:0] d;
        a = rpt_cmd_q.pop_front();
        d = rpt_dat_q.pop_front();
        if (rpt_index >= rpt_addr.size() || a != rpt_addr[rpt_index] || d !== rpt_data[rpt_index])
        begin
          $error("report entry %0d at %h differs", rpt_index, a);
          errors++;
        end
        rpt_index++;
        rpt_done_due.push_back(cycles + $urandom_range(5, 40));
        rpt_done_bad.push_back(a >= ERR_BASE && a < ERR_BASE + 64'h1000_0000);
      end
      rpt_done_valid <= 1'b0;
      rpt_done_err   <= 1'b0;
      if (rpt_done_due.size() != 0 && rpt_done_due[0] <= cycles) begin
        void'(rpt_done_due.pop_front());
        rpt_done_valid <= 1'b1;
        rpt_done_err   <= rpt_done_bad.pop_front();
      end

      if (gcpl_valid && gcpl_ready) begin
        cpl_t e;
        if (gcpl_status == 8'd9) singular_cpls++;
        if (gcpl_status == 8'd1) invalid_cpls++;
        if (gcpl_status == 8'd6) unrec_cpls++;
        if (cpl_wait[gcpl_job].size() == 0) begin
          $error("completion of idle job %0d", gcpl_job);
          errors++;
        end else begin
          e = cpl_wait[gcpl_job].pop_front();
          if (gcpl_status !== e.status[7:0] || gcpl_rel !== e.rel[0] ||
              e.status != 1 && e.status != 5 && (gcpl_tier !== e.tier[1:0] ||
              gcpl_profile !== e.profile[2:0] || gcpl_unit !== e.unit[1:0] ||
              gcpl_pool !== e.pool[3:0] || gcpl_len !== e.len[31:0]) ||
              e.status != 5 && gcpl_clen !== e.clen[31:0] ||
              !e.any_result && gcpl_result !== e.result) begin
            $error("gcpl job %0d: status %0d result %h clen %0d, expected %0d %h %0d", gcpl_job,
                   gcpl_status, gcpl_result, gcpl_clen, e.status, e.result, e.clen);
            errors++;
          end
          busy_job[gcpl_job] = 0;
          cpl_count++;
        end
      end
    end
  end

  // reset, watchdog and the end of the run
  initial begin
    if (!$value$plusargs("build=%s", build)) build = ".";
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("perf=%d", perf));
    void'($value$plusargs("serial=%d", serial));
    void'($value$plusargs("early=%d", early_min));
    void'($value$plusargs("singular=%d", singular_min));
    void'($value$plusargs("solve_delay=%d", solve_delay));
    void'($value$plusargs("lrc=%d", lrc_min));
    void'($value$plusargs("wait=%d", wait_min));
    load();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (cpl_count < cpls.size()) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $error("watchdog: %0d of %0d completions after %0d cycles", cpl_count, cpls.size(), cycles);
        $fatal(1, "TEST FAILED");
      end
    end
    repeat (20) @(posedge clk);
    if (str_index != strs.size() || col_index != cols.size() || cmd_index != cmds.size() ||
        gjob_index != gjob_exp.size() || rpt_index != rpt_addr.size() ||
        par_q.size() != 0 || chk_q.size() != 0 || madm_index != madm_exp.size() ||
        mobj_index != mobjs.size() || mgo_index != mgo_exp.size()) begin
      $error("streams incomplete: str %0d/%0d col %0d/%0d cmd %0d/%0d gjob %0d/%0d rpt %0d/%0d",
             str_index, strs.size(), col_index, cols.size(), cmd_index, cmds.size(), gjob_index,
             gjob_exp.size(), rpt_index, rpt_addr.size());
      errors++;
    end
    $display("%0d jobs, %0d cycles, %0d gstr words, %0d column words", cpls.size(), cycles,
             strs.size(), cols.size());
    $display("%0d early starts, %0d stale stripes, %0d restarts before the verify result, %0d ended",
             early_starts, stale_stripes, restarts_before_verify, stale_aborts);
    if (early_min != 0 && (early_starts < early_min || restarts_before_verify == 0 ||
                           stale_aborts == 0)) begin
      $error("too few early starts, restarts or aborted early stripes");
      errors++;
    end
    $display("%0d singular stale stripes, %0d singular kept early stripes, %0d singular restarts, %0d SINGULAR completions",
             stale_singular, kept_singular, fresh_singular, singular_cpls);
    if (singular_min != 0 && (stale_singular < singular_min || kept_singular == 0 ||
                              fresh_singular == 0)) begin
      $error("too few singular early stripes, kept or restarted");
      errors++;
    end
    $display("%0d cycles of verify results waiting for an early pass", early_waits);
    if (early_waits < wait_min) begin
      $error("verify results waited %0d cycles for early passes, fewer than %0d", early_waits,
             wait_min);
      errors++;
    end
    $display("%0d stripes with fewer than k survivors, %0d INVALID, %0d UNRECOVERABLE completions",
             short_stripes, invalid_cpls, unrec_cpls);
    if (lrc_min != 0 && (short_stripes < lrc_min || invalid_cpls == 0 || unrec_cpls == 0)) begin
      $error("too few stripes with fewer than k survivors, INVALID or UNRECOVERABLE completions");
      errors++;
    end
    if (perf != 0) begin
      real rate_words;
      rate_words = real'(strs.size()) / real'(str_final - str_first + 1);
      $display("gstr %0.3f words per cycle, %0d of %0d next-job first stripes during phase B",
               rate_words, overlaps, jobs.size() - 1);
      if (rate_words < 0.85 || overlaps != jobs.size() - 1) begin
        $error("phase B rate below 0.85 words per cycle or a next job did not overlap");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

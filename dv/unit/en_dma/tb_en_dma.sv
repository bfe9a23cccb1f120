// covers: REQ-DMA-001 REQ-DMA-002 REQ-DMA-003 REQ-DMA-004 REQ-DMA-005 REQ-DMA-006 REQ-DMA-007 REQ-DMA-008 REQ-DMA-010 REQ-DMA-011 REQ-DMA-012 REQ-DMA-013 REQ-DMA-014 REQ-DMA-015 REQ-DMA-016 REQ-DMA-020 REQ-DMA-021 REQ-DMA-022 REQ-DMA-023 REQ-DMA-030 REQ-DMA-031 REQ-DMA-032 REQ-DMA-033 REQ-DMA-040 REQ-DMA-041 REQ-DMA-042 REQ-DMA-043 REQ-DMA-044 REQ-DMA-045 REQ-DMA-050
module tb_en_dma;

  localparam int RdClients = 6;
  localparam int WrClients = 3;
  localparam logic [RdClients*8-1:0] Credits = {8'd192, 8'd160, 8'd64, 8'd24, 8'd4, 8'd4};
  localparam logic [RdClients*4-1:0] RdIds = {4'd6, 4'd5, 4'd4, 4'd3, 4'd1, 4'd0};
  localparam logic [WrClients*4-1:0] WrIds = {4'd2, 4'd1, 4'd0};
  localparam longint unsigned SlvBase = 64'h6000_0000;
  localparam longint unsigned DecBase = 64'h7000_0000;

  // scenarios
  localparam int ModeRandom = 0;
  localparam int ModeClean = 1;
  localparam int ModeSmall = 2;
  localparam int ModePerf = 3;
  localparam int ModeWide = 4;
  localparam int ModeLists = 5;
  localparam int Ports = 2;
  localparam logic [Ports*4-1:0] SglIds = {4'd11, 4'd2};

  logic                     clk;
  logic                     rst_n = 1'b1;

  logic [    RdClients-1:0] rd_cmd_valid;
  logic [    RdClients-1:0] rd_cmd_ready;
  logic [ RdClients*64-1:0] rd_cmd_addr;
  logic [ RdClients*24-1:0] rd_cmd_len;
  logic [  RdClients*4-1:0] rd_cmd_job;
  logic [    RdClients-1:0] rd_cmd_tagged;
  logic [    RdClients-1:0] rd_cmd_eop;
  logic [    RdClients-1:0] rd_dat_valid;
  logic [RdClients*512-1:0] rd_dat_data;
  logic [  RdClients*7-1:0] rd_dat_bytes;
  logic [    RdClients-1:0] rd_dat_eop;
  logic [    RdClients-1:0] rd_dat_err;
  logic [    RdClients-1:0] rd_credit;
  logic [    WrClients-1:0] wr_cmd_valid;
  logic [    WrClients-1:0] wr_cmd_ready;
  logic [ WrClients*64-1:0] wr_cmd_addr;
  logic [ WrClients*13-1:0] wr_cmd_len;
  logic [  WrClients*4-1:0] wr_cmd_job;
  logic [    WrClients-1:0] wr_cmd_tagged;
  logic [    WrClients-1:0] wr_dat_valid;
  logic [    WrClients-1:0] wr_dat_ready;
  logic [WrClients*256-1:0] wr_dat_data;
  logic [    WrClients-1:0] wr_dat_last;
  logic [    WrClients-1:0] wr_done_valid;
  logic [    WrClients-1:0] wr_done_err;
  logic [        Ports-1:0] sgl_cmd_valid;
  logic [        Ports-1:0] sgl_cmd_ready;
  logic [     Ports*64-1:0] sgl_cmd_addr;
  logic [     Ports*16-1:0] sgl_cmd_cnt;
  logic [      Ports*4-1:0] sgl_cmd_job;
  logic [        Ports-1:0] sgl_seg_valid;
  logic [        Ports-1:0] sgl_seg_ready;
  logic [     Ports*64-1:0] sgl_seg_addr;
  logic [     Ports*32-1:0] sgl_seg_len;
  logic [        Ports-1:0] sgl_seg_last;
  logic [        Ports-1:0] sgl_seg_err;
  logic                     job_start_valid;
  logic [              3:0] job_start_job;
  logic                     split_short_valid;
  logic [              3:0] split_short_job;
  logic [             15:0] job_busy;
  logic [             15:0] job_err;

  logic [              3:0] awid;
  logic [             63:0] awaddr;
  logic [              7:0] awlen;
  logic [              2:0] awsize;
  logic [              1:0] awburst;
  logic                     awlock;
  logic [              3:0] awcache;
  logic [              2:0] awprot;
  logic                     awvalid;
  logic                     awready;
  logic [            511:0] wdata;
  logic [             63:0] wstrb;
  logic                     wlast;
  logic                     wvalid;
  logic                     wready;
  logic [              3:0] bid;
  logic [              1:0] bresp;
  logic                     bvalid;
  logic                     bready;
  logic [              3:0] arid;
  logic [             63:0] araddr;
  logic [              7:0] arlen;
  logic [              2:0] arsize;
  logic [              1:0] arburst;
  logic                     arlock;
  logic [              3:0] arcache;
  logic [              2:0] arprot;
  logic                     arvalid;
  logic                     arready;
  logic [              3:0] rid;
  logic [            511:0] rdata;
  logic [              1:0] rresp;
  logic                     rlast;
  logic                     rvalid;
  logic                     rready;

  en_dma #(
      .RD_CREDITS(Credits),
      .RD_IDS    (RdIds),
      .WR_IDS    (WrIds)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_cmd_valid     (rd_cmd_valid),
      .rd_cmd_ready     (rd_cmd_ready),
      .rd_cmd_addr      (rd_cmd_addr),
      .rd_cmd_len       (rd_cmd_len),
      .rd_cmd_job       (rd_cmd_job),
      .rd_cmd_tagged    (rd_cmd_tagged),
      .rd_cmd_eop       (rd_cmd_eop),
      .rd_dat_valid     (rd_dat_valid),
      .rd_dat_data      (rd_dat_data),
      .rd_dat_bytes     (rd_dat_bytes),
      .rd_dat_eop       (rd_dat_eop),
      .rd_dat_err       (rd_dat_err),
      .rd_credit        (rd_credit),
      .wr_cmd_valid     (wr_cmd_valid),
      .wr_cmd_ready     (wr_cmd_ready),
      .wr_cmd_addr      (wr_cmd_addr),
      .wr_cmd_len       (wr_cmd_len),
      .wr_cmd_job       (wr_cmd_job),
      .wr_cmd_tagged    (wr_cmd_tagged),
      .wr_dat_valid     (wr_dat_valid),
      .wr_dat_ready     (wr_dat_ready),
      .wr_dat_data      (wr_dat_data),
      .wr_dat_last      (wr_dat_last),
      .wr_done_valid    (wr_done_valid),
      .wr_done_err      (wr_done_err),
      .sgl_cmd_valid    (sgl_cmd_valid),
      .sgl_cmd_ready    (sgl_cmd_ready),
      .sgl_cmd_addr     (sgl_cmd_addr),
      .sgl_cmd_cnt      (sgl_cmd_cnt),
      .sgl_cmd_job      (sgl_cmd_job),
      .sgl_seg_valid    (sgl_seg_valid),
      .sgl_seg_ready    (sgl_seg_ready),
      .sgl_seg_addr     (sgl_seg_addr),
      .sgl_seg_len      (sgl_seg_len),
      .sgl_seg_last     (sgl_seg_last),
      .sgl_seg_err      (sgl_seg_err),
      .job_start_valid  (job_start_valid),
      .job_start_job    (job_start_job),
      .split_short_valid(split_short_valid),
      .split_short_job  (split_short_job),
      .job_busy         (job_busy),
      .job_err          (job_err),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awlock     (awlock),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_arlock     (arlock),
      .m_axi_arcache    (arcache),
      .m_axi_arprot     (arprot),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (rlast),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready)
  );

  en_dma_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  // commands of the run
  typedef struct {
    longint unsigned addr;
    int              len;
    int              job;
    bit              tag_on;
    bit              eop;
    bit              bad;
  } rcmd_t;

  typedef struct {
    longint unsigned addr;
    int              len;
    int              job;
    bit              tag_on;
    bit              bad;
    byte unsigned    data[];
  } wcmd_t;

  typedef struct {
    longint unsigned addr;
    int              cnt;
    int              job;
    bit              bad;
  } scmd_t;

  typedef struct {
    byte unsigned val;
    bit           may_err;
    bit           last;
  } xbyte_t;

  int mode;
  int debug;
  int max_cycles;
  int rd_cmds;
  int wr_cmds;
  int sgl_cmds;
  int sgl_ports;
  int seg_pct;
  int entry_len;
  int list_len;
  int seg_rate_min;
  int seg_hold;
  int err_pct;
  int credit_pct;
  int valid_pct;
  int short_job;
  int peak_min;
  int hold_client;
  int hold_cycles;
  bit short_sent = 0;
  int errors = 0;
  longint cycle = 0;

  rcmd_t rcmds[RdClients][$];
  wcmd_t wcmds[WrClients][$];
  scmd_t scmds[Ports][$];
  bit fails[16];
  bit bad_jobs[16];

  xbyte_t expect_rd[RdClients][$];
  int wr_done_seen[WrClients];
  int sgl_done = 0;
  longint rd_beats_seen[RdClients];

  function automatic void fail(string what);
    errors++;
    $error("%0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit may_fail(int job, bit tag_on, bit bad);
    return bad || (tag_on && fails[job]);
  endfunction

  function automatic int pick(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // errors land on a few jobs only, so the others must stay clean
  int bad_list[3];
  function automatic int bad_job();
    return bad_list[$urandom_range(2)];
  endfunction

  // read commands
  function automatic void make_reads();
    for (int c = 0; c < RdClients; c++) begin
      int left_in_packet = 0;
      for (int n = 0; n < rd_cmds; n++) begin
        rcmd_t r;
        int shape;
        if (left_in_packet == 0) left_in_packet = $urandom_range(4, 1);
        left_in_packet--;
        shape = $urandom_range(99);
        if (mode == ModeSmall) r.len = $urandom_range(80, 1);
        else if (mode == ModePerf || mode == ModeWide) r.len = 16384;
        else if (shape < 40) r.len = $urandom_range(64, 1);
        else if (shape < 80) r.len = $urandom_range(600, 1);
        else if (shape < 95) r.len = $urandom_range(5000, 1);
        else r.len = $urandom_range(20000, 4096);
        r.bad = (mode == ModeRandom || mode == ModeSmall) && pick(err_pct);
        if (r.bad) begin
          r.addr = (pick(50) ? SlvBase : DecBase) + 64'h0100_0000 + $urandom_range(1 << 20);
        end else if (mode == ModePerf) begin
          r.addr = 64'h4_0000_0000 + longint'(n) * 16384;
        end else if (pick(10)) begin
          r.addr = 64'hFFFF_0000 + $urandom_range(1 << 16);
        end else begin
          r.addr = 64'h1_0000_0000 + longint'(c) * 64'h1000_0000 + $urandom_range(1 << 22);
        end
        r.tag_on = !pick(20);
        r.job = r.bad ? bad_job() : $urandom_range(15);
        if (mode == ModePerf) r.tag_on = 1;
        r.eop = (left_in_packet == 0) || (n == rd_cmds - 1);
        if (r.eop) left_in_packet = 0;
        rcmds[c].push_back(r);
      end
    end
  endfunction

  // write commands in disjoint ranges
  function automatic void make_writes();
    longint unsigned next[WrClients];
    longint unsigned next_bad;
    next_bad = SlvBase + 64'h0800_0000;
    for (int c = 0; c < WrClients; c++) next[c] = 64'h2_0000_0000 + longint'(c) * 64'h1000_0000;
    for (int c = 0; c < WrClients; c++) begin
      for (int n = 0; n < wr_cmds; n++) begin
        wcmd_t w;
        longint unsigned base;
        int off;
        w.bad = (mode == ModeRandom || mode == ModeSmall) && pick(err_pct);
        if (c == 0 || mode == ModeSmall) begin
          int kind;
          kind = $urandom_range(2);
          if (kind == 0) begin
            w.len = 32;
            off   = 32 * $urandom_range(1);
          end else if (kind == 1) begin
            w.len = 4;
            off   = 4 * $urandom_range(15);
          end else begin
            w.len = $urandom_range(32, 1);
            off   = $urandom_range(64 - w.len);
          end
          if (c != 0 && pick(50)) begin
            w.len = $urandom_range(200, 33);
            off   = 0;
          end
        end else begin
          int shape;
          shape = $urandom_range(99);
          if (mode == ModePerf || shape < 30) w.len = 4096;
          else if (shape < 60) w.len = $urandom_range(256, 1);
          else w.len = $urandom_range(4096, 1);
          off = 0;
        end
        if (w.bad) begin
          base = next_bad;
          next_bad += ((w.len + off + 63) / 64) * 64 + 64 * $urandom_range(4);
        end else begin
          if (mode != ModePerf) next[c] += 64 * $urandom_range(70);
          base = next[c];
          next[c] += ((w.len + off + 63) / 64) * 64;
        end
        w.addr = base + off;
        w.tag_on = !pick(20);
        w.job = w.bad ? bad_job() : $urandom_range(15);
        if (mode == ModePerf) w.tag_on = 1;
        w.data = new[w.len];
        foreach (w.data[i]) w.data[i] = $urandom_range(255);
        mem.claim(w.addr, w.len, int'(WrIds[c*4+:4]));
        wcmds[c].push_back(w);
      end
    end
  endfunction

  // lists of each port in a range of their own; fixed-size entries are written into memory
  function automatic void make_lists();
    longint unsigned next_list[Ports];
    for (int p = 0; p < Ports; p++) next_list[p] = 64'h3_0000_0000 + p * 64'h0800_0000;
    for (int p = 0; p < Ports; p++) begin
      if (!sgl_ports[p]) continue;
      for (int n = 0; n < sgl_cmds; n++) begin
        scmd_t s;
        s.bad = (mode == ModeRandom) && pick(err_pct);
        s.cnt = pick(20) ? $urandom_range(200, 17) : $urandom_range(16, 1);
        s.addr = (s.bad ? DecBase + 64'h0200_0000 + p * 64'h0100_0000 :
            64'h3_0000_0000 + p * 64'h0800_0000) + 16 * $urandom_range(1 << 16);
        s.job = s.bad ? bad_job() : $urandom_range(15);
        if (mode == ModeLists) begin
          s.cnt = list_len;
          s.addr = next_list[p] + 16 * $urandom_range(3);
          next_list[p] = s.addr + 16 * s.cnt + 64;
          for (int e = 0; e < s.cnt; e++) begin
            longint unsigned a = s.addr + 16 * e;
            longint unsigned dst = 64'h5_0000_0000 + 64'h100_0000 * p + entry_len * (n * s.cnt + e);
            for (int i = 0; i < 8; i++) mem.mem[a+i] = dst[i*8+:8];
            for (int i = 0; i < 4; i++) mem.mem[a+8+i] = 8'(entry_len >> (8 * i));
          end
        end
        scmds[p].push_back(s);
      end
    end
  endfunction

  // jobs that must end failed
  function automatic void make_jobs();
    for (int j = 0; j < 16; j++) fails[j] = 0;
    for (int c = 0; c < RdClients; c++)
    for (int n = 0; n < rcmds[c].size(); n++)
    if (rcmds[c][n].bad && rcmds[c][n].tag_on) fails[rcmds[c][n].job] = 1;
    for (int c = 0; c < WrClients; c++)
    for (int n = 0; n < wcmds[c].size(); n++)
    if (wcmds[c][n].bad && wcmds[c][n].tag_on) fails[wcmds[c][n].job] = 1;
    for (int p = 0; p < Ports; p++) foreach (scmds[p][n]) if (scmds[p][n].bad) fails[scmds[p][n].job] = 1;
    short_job = -1;
    if (mode == ModeRandom) begin
      for (int j = 0; j < 16; j++) begin
        if (!fails[j] && short_job < 0 && pick(50)) short_job = j;
      end
      if (short_job >= 0) fails[short_job] = 1;
    end
  endfunction

  function automatic void expect_reads();
    for (int c = 0; c < RdClients; c++) begin
      for (int n = 0; n < rcmds[c].size(); n++) begin
        rcmd_t r;
        r = rcmds[c][n];
        for (int i = 0; i < r.len; i++) begin
          xbyte_t x;
          x.val = mem.pattern(r.addr + i);
          x.may_err = may_fail(r.job, r.tag_on, r.bad);
          x.last = r.eop && (i == r.len - 1);
          expect_rd[c].push_back(x);
        end
      end
    end
  endfunction

  // drivers
  task automatic drive_reads(int c);
    for (int n = 0; n < rcmds[c].size(); n++) begin
      while (!pick(valid_pct)) @(posedge clk);
      rd_cmd_valid[c] <= 1;
      rd_cmd_addr[c*64+:64] <= rcmds[c][n].addr;
      rd_cmd_len[c*24+:24] <= rcmds[c][n].len;
      rd_cmd_job[c*4+:4] <= rcmds[c][n].job;
      rd_cmd_tagged[c] <= rcmds[c][n].tag_on;
      rd_cmd_eop[c] <= rcmds[c][n].eop;
      @(posedge clk);
      while (!rd_cmd_ready[c]) @(posedge clk);
      rd_cmd_valid[c] <= 0;
    end
  endtask

  task automatic drive_one_read(int c, rcmd_t r);
    rd_cmd_valid[c] <= 1;
    rd_cmd_addr[c*64+:64] <= r.addr;
    rd_cmd_len[c*24+:24] <= r.len;
    rd_cmd_job[c*4+:4] <= r.job;
    rd_cmd_tagged[c] <= r.tag_on;
    rd_cmd_eop[c] <= r.eop;
    @(posedge clk);
    while (!rd_cmd_ready[c]) @(posedge clk);
    rd_cmd_valid[c] <= 0;
  endtask

  task automatic drive_write_cmds(int c);
    for (int n = 0; n < wcmds[c].size(); n++) begin
      while (!pick(valid_pct)) @(posedge clk);
      wr_cmd_valid[c] <= 1;
      wr_cmd_addr[c*64+:64] <= wcmds[c][n].addr;
      wr_cmd_len[c*13+:13] <= wcmds[c][n].len;
      wr_cmd_job[c*4+:4] <= wcmds[c][n].job;
      wr_cmd_tagged[c] <= wcmds[c][n].tag_on;
      @(posedge clk);
      while (!wr_cmd_ready[c]) @(posedge clk);
      wr_cmd_valid[c] <= 0;
    end
  endtask

  task automatic drive_write_data(int c);
    for (int n = 0; n < wcmds[c].size(); n++) begin
      int words;
      words = (wcmds[c][n].len + 31) / 32;
      for (int w = 0; w < words; w++) begin
        logic [255:0] d;
        for (int i = 0; i < 32; i++) begin
          d[i*8+:8] = (32 * w + i < wcmds[c][n].len) ? wcmds[c][n].data[32*w+i] : 8'($urandom);
        end
        while (!pick(valid_pct)) @(posedge clk);
        wr_dat_valid[c] <= 1;
        wr_dat_data[c*256+:256] <= d;
        wr_dat_last[c] <= (w == words - 1);
        @(posedge clk);
        while (!wr_dat_ready[c]) @(posedge clk);
        wr_dat_valid[c] <= 0;
      end
    end
  endtask

  task automatic drive_lists(int p);
    foreach (scmds[p][n]) begin
      while (!pick(valid_pct)) @(posedge clk);
      sgl_cmd_valid[p] <= 1;
      sgl_cmd_addr[p*64+:64] <= scmds[p][n].addr;
      sgl_cmd_cnt[p*16+:16] <= scmds[p][n].cnt;
      sgl_cmd_job[p*4+:4] <= scmds[p][n].job;
      @(posedge clk);
      while (!sgl_cmd_ready[p]) @(posedge clk);
      sgl_cmd_valid[p] <= 0;
    end
  endtask

  // read data, credits and the byte stream check
  int held[RdClients];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < RdClients; c++) begin
        rd_credit[c] <= 0;
        if (held[c] > 0 && pick(credit_pct) && !(c == hold_client && cycle < hold_cycles)) begin
          held[c]--;
          rd_credit[c] <= 1;
        end
        if (rd_dat_valid[c]) begin
          int n;
          bit any_may;
          bit eop;
          held[c]++;
          rd_beats_seen[c]++;
          if (debug)
            $display(
                "%0d: client %0d beat bytes %0d eop %0d err %0d data %h",
                cycle,
                c,
                rd_dat_bytes[c*7+:7],
                rd_dat_eop[c],
                rd_dat_err[c],
                rd_dat_data[c*512+:512]
            );
          if (held[c] > int'(Credits[c*8+:8]))
            fail($sformatf(
                 "client %0d holds %0d beats over its %0d credits", c, held[c], Credits[c*8+:8]));
          n = 0;
          any_may = 0;
          eop = 0;
          while (n < 64 && !eop) begin
            xbyte_t x;
            byte unsigned got;
            if (expect_rd[c].size() == 0) begin
              fail($sformatf("client %0d: beat beyond its commands", c));
              break;
            end
            x   = expect_rd[c].pop_front();
            got = rd_dat_data[c*512+n*8+:8];
            if (got != x.val && !(x.may_err && got == 0))
              fail($sformatf("client %0d byte %0d: got %02h expected %02h", c, n, got, x.val));
            any_may |= x.may_err;
            eop = x.last;
            n++;
          end
          if (rd_dat_eop[c] != eop)
            fail($sformatf("client %0d: eop %0d expected %0d", c, rd_dat_eop[c], eop));
          if (rd_dat_bytes[c*7+:7] != n)
            fail($sformatf("client %0d: bytes %0d expected %0d", c, rd_dat_bytes[c*7+:7], n));
          if (rd_dat_err[c] && !any_may) fail($sformatf("client %0d: err on a clean beat", c));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (debug > 1 && dut.u_rd_pack.in_valid)
      $display(
          "%0d: s2 client %0d lo %0d bytes %0d eop %0d err %0d pos %0d",
          cycle,
          dut.u_rd_pack.in_client,
          dut.u_rd_pack.in_lo,
          dut.u_rd_pack.in_bytes,
          dut.u_rd_pack.in_eop,
          dut.u_rd_pack.in_err,
          dut.u_rd_pack.in_pos
      );
    if (debug > 1 && rvalid)
      $display("%0d: r id %0d resp %0d last %0d data %h", cycle, rid, rresp, rlast, rdata);
  end

  // coverage of the error paths
  int local_reads = 0;
  int local_writes = 0;
  int err_beats = 0;
  int err_dones = 0;
  int err_segs = 0;
  int spills = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_rd_issue.issue && dut.u_rd_issue.sel_fail) local_reads++;
      if (dut.u_wr.issue && dut.u_wr.sel_fail) local_writes++;
      if (dut.u_rd_pack.second_valid) spills++;
      err_beats += $countones(rd_dat_valid & rd_dat_err);
      err_dones += $countones(wr_done_valid & wr_done_err);
      err_segs += $countones(sgl_seg_valid & sgl_seg_ready & sgl_seg_err);
    end
  end

  // every read burst carries the id of the client whose range it reads
  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      if (araddr >= 64'h1_0010_0000 && araddr < 64'h1_0000_0000 + RdClients * 64'h1000_0000) begin
        int c;
        c = int'((araddr - 64'h1_0000_0000) >> 28);
        if (arid != RdIds[c*4+:4]) fail($sformatf("read of client %0d on id %0d", c, arid));
      end
      for (int p = 0; p < Ports; p++) begin
        if (araddr >= 64'h3_0000_0000 + p * 64'h0800_0000 &&
            araddr < 64'h3_0800_0000 + p * 64'h0800_0000 && arid != SglIds[p*4+:4])
          fail($sformatf("list read of port %0d on id %0d", p, arid));
      end
    end
  end

  // write completions
  int wr_pending[16];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < WrClients; c++) begin
        if (wr_done_valid[c]) begin
          wcmd_t w;
          bit may;
          if (wr_done_seen[c] >= wcmds[c].size()) begin
            fail($sformatf("write client %0d: completion beyond its commands", c));
          end else begin
            w = wcmds[c][wr_done_seen[c]];
            if (debug)
              $display(
                  "%0d: write client %0d done %0d err %0d",
                  cycle,
                  c,
                  wr_done_seen[c],
                  wr_done_err[c]
              );
            may = may_fail(w.job, w.tag_on, w.bad);
            if (w.bad && !wr_done_err[c])
              fail($sformatf("write client %0d cmd %0d: no err", c, wr_done_seen[c]));
            if (!may && wr_done_err[c])
              fail($sformatf("write client %0d cmd %0d: err", c, wr_done_seen[c]));
            if (!wr_done_err[c]) begin
              for (int i = 0; i < w.len; i++) begin
                if (mem.peek(w.addr + i) != w.data[i]) begin
                  fail($sformatf(
                       "write client %0d cmd %0d byte %0d: memory %02h expected %02h",
                       c,
                       wr_done_seen[c],
                       i,
                       mem.peek(
                           w.addr + i
                       ),
                       w.data[i]
                       ));
                  break;
                end
              end
            end
            if (w.tag_on) wr_pending[w.job]--;
          end
          wr_done_seen[c]++;
        end
      end
    end
  end

  // list segments
  int sgl_index[Ports];
  int sgl_entry[Ports];
  longint seg_first[Ports];
  longint seg_last_cycle[Ports];
  longint seg_count[Ports];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        sgl_seg_ready[p] <= pick(seg_pct) && !(p == 0 && cycle < seg_hold);
        if (sgl_seg_valid[p] && sgl_seg_ready[p]) begin
          if (seg_first[p] < 0) seg_first[p] = cycle;
          seg_last_cycle[p] = cycle;
          seg_count[p]++;
          if (sgl_index[p] >= scmds[p].size()) begin
            fail($sformatf("port %0d: segment beyond the lists", p));
          end else begin
            scmd_t s;
            longint unsigned a;
            logic [63:0] want_addr;
            logic [31:0] want_len;
            logic [63:0] got_addr;
            logic [31:0] got_len;
            s = scmds[p][sgl_index[p]];
            a = s.addr + 16 * sgl_entry[p];
            got_addr = sgl_seg_addr[p*64+:64];
            got_len = sgl_seg_len[p*32+:32];
            for (int i = 0; i < 8; i++) want_addr[i*8+:8] = mem.peek(a + i);
            for (int i = 0; i < 4; i++) want_len[i*8+:8] = mem.peek(a + 8 + i);
            if (sgl_seg_err[p]) begin
              if (!may_fail(s.job, 1'b1, s.bad))
                fail($sformatf("port %0d list %0d: err on a clean list", p, sgl_index[p]));
              if (!sgl_seg_last[p]) fail("err segment without last");
            end else begin
              if (s.bad) begin
                if (sgl_entry[p] == s.cnt - 1)
                  fail($sformatf("port %0d list %0d: bad list without err", p, sgl_index[p]));
              end
              if (got_addr != want_addr || got_len != want_len)
                fail($sformatf(
                     "port %0d list %0d entry %0d: got %h/%h expected %h/%h",
                     p,
                     sgl_index[p],
                     sgl_entry[p],
                     got_addr,
                     got_len,
                     want_addr,
                     want_len
                     ));
              if (sgl_seg_last[p] != (sgl_entry[p] == s.cnt - 1))
                fail($sformatf(
                     "port %0d list %0d entry %0d: last %0d",
                     p,
                     sgl_index[p],
                     sgl_entry[p],
                     sgl_seg_last[p]
                     ));
            end
            if (sgl_seg_last[p]) begin
              sgl_index[p]++;
              sgl_entry[p] = 0;
            end else begin
              sgl_entry[p]++;
            end
          end
        end
      end
    end
  end

  function automatic bit lists_done();
    for (int p = 0; p < Ports; p++) if (sgl_index[p] < scmds[p].size()) return 0;
    return 1;
  endfunction

  // job accounting
  bit busy_due[16];
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int j = 0; j < 16; j++) begin
        if (busy_due[j] && !job_busy[j]) begin
          fail($sformatf("job %0d not busy after a command", j));
          if (debug)
            $display(
                "inc_valid_q %b inc_job_q %h start %0d",
                dut.u_job.inc_valid_q,
                dut.u_job.inc_job_q,
                dut.u_job.start_valid_q
            );
        end
        if (wr_pending[j] > 0 && !job_busy[j]) fail($sformatf("job %0d idle with writes open", j));
        busy_due[j] = 0;
      end
      for (int c = 0; c < RdClients; c++) begin
        if (rd_cmd_valid[c] && rd_cmd_ready[c] && rd_cmd_tagged[c]) begin
          busy_due[rd_cmd_job[c*4+:4]] = 1;
          if (debug) $display("%0d: read client %0d accept job %0d", cycle, c, rd_cmd_job[c*4+:4]);
        end
      end
      for (int c = 0; c < WrClients; c++) begin
        if (wr_cmd_valid[c] && wr_cmd_ready[c] && wr_cmd_tagged[c]) begin
          busy_due[wr_cmd_job[c*4+:4]] = 1;
          wr_pending[wr_cmd_job[c*4+:4]]++;
        end
      end
      for (int p = 0; p < Ports; p++)
      if (sgl_cmd_valid[p] && sgl_cmd_ready[p]) busy_due[sgl_cmd_job[p*4+:4]] = 1;

      // a client that returns no credit must not hold up the others
      if (hold_client >= 0 && cycle == hold_cycles) begin
        for (int c = 0; c < RdClients; c++) begin
          if (c != hold_client && expect_rd[c].size() != 0)
            fail($sformatf(
                 "client %0d still waits for %0d bytes while client %0d holds its credit",
                 c,
                 expect_rd[c].size(),
                 hold_client
                 ));
        end
        if (!lists_done()) fail("lists still pending while a client holds its credit");
        $display("%0d: client %0d releases its credit", cycle, hold_client);
      end
      // a port whose consumer stops must not hold up the other port
      if (seg_hold > 0 && cycle == seg_hold) begin
        for (int p = 1; p < Ports; p++)
        if (sgl_index[p] < scmds[p].size())
          fail($sformatf("port %0d still has lists while port 0 is held", p));
      end
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic bit all_done();
    for (int c = 0; c < RdClients; c++) if (expect_rd[c].size() != 0) return 0;
    for (int c = 0; c < WrClients; c++) if (wr_done_seen[c] < wcmds[c].size()) return 0;
    if (!lists_done()) return 0;
    if (short_job >= 0 && !short_sent) return 0;
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = ModeRandom;
    if (!$value$plusargs("debug=%d", debug)) debug = 0;
    mem.debug = debug;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("rd=%d", rd_cmds)) rd_cmds = 60;
    if (!$value$plusargs("wr=%d", wr_cmds)) wr_cmds = 60;
    if (!$value$plusargs("sgl=%d", sgl_cmds)) sgl_cmds = 40;
    if (!$value$plusargs("ports=%d", sgl_ports)) sgl_ports = 3;
    if (!$value$plusargs("seg=%d", seg_pct)) seg_pct = 70;
    if (!$value$plusargs("entry=%d", entry_len)) entry_len = 16;
    if (!$value$plusargs("list=%d", list_len)) list_len = 256;
    if (!$value$plusargs("seg_rate=%d", seg_rate_min)) seg_rate_min = 0;
    if (!$value$plusargs("seg_hold=%d", seg_hold)) seg_hold = 0;
    if (!$value$plusargs("err=%d", err_pct)) err_pct = 4;
    if (!$value$plusargs("credit=%d", credit_pct)) credit_pct = 70;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 70;
    if (!$value$plusargs("peak=%d", peak_min)) peak_min = 0;
    if (!$value$plusargs("hold_client=%d", hold_client)) hold_client = -1;
    if (!$value$plusargs("hold_cycles=%d", hold_cycles)) hold_cycles = 0;
    void'($value$plusargs("lat_min=%d", mem.lat_min));
    void'($value$plusargs("lat_max=%d", mem.lat_max));
    if ($value$plusargs("stall=%d", mem.ar_stall_pct)) begin
      mem.aw_stall_pct = mem.ar_stall_pct;
      mem.w_stall_pct  = mem.ar_stall_pct;
      mem.r_gap_pct    = mem.ar_stall_pct;
      mem.b_gap_pct    = mem.ar_stall_pct;
    end

    rd_cmd_valid = 0;
    wr_cmd_valid = 0;
    wr_dat_valid = 0;
    wr_dat_last = 0;
    sgl_cmd_valid = 0;
    rd_credit = 0;
    job_start_valid = 0;
    job_start_job = 0;
    split_short_valid = 0;
    split_short_job = 0;
    rd_cmd_addr = 0;
    rd_cmd_len = 0;
    rd_cmd_job = 0;
    rd_cmd_tagged = 0;
    rd_cmd_eop = 0;
    wr_cmd_addr = 0;
    wr_cmd_len = 0;
    wr_cmd_job = 0;
    wr_cmd_tagged = 0;
    wr_dat_data = 0;
    sgl_cmd_addr = 0;
    sgl_cmd_cnt = 0;
    sgl_cmd_job = 0;
    sgl_seg_ready = 0;
    for (int p = 0; p < Ports; p++) begin
      sgl_index[p] = 0;
      sgl_entry[p] = 0;
      seg_first[p] = -1;
      seg_last_cycle[p] = 0;
      seg_count[p] = 0;
    end
    for (int j = 0; j < 16; j++) begin
      wr_pending[j] = 0;
      busy_due[j]   = 0;
    end
    for (int c = 0; c < RdClients; c++) begin
      held[c] = 0;
      rd_beats_seen[c] = 0;
    end
    for (int c = 0; c < WrClients; c++) wr_done_seen[c] = 0;

    if (mode == ModePerf) begin
      rd_cmds  = (rd_cmds > 0) ? rd_cmds : 1;
      sgl_cmds = 0;
    end
    for (int i = 0; i < 3; i++) bad_list[i] = $urandom_range(15);
    make_reads();
    if (mode == ModePerf) begin
      for (int c = 0; c < RdClients - 1; c++) rcmds[c].delete();
      wcmds[0].delete();
    end
    make_writes();
    if (mode == ModePerf) wcmds[0].delete();
    if (mode == ModeLists) begin
      for (int c = 0; c < RdClients; c++) rcmds[c].delete();
      for (int c = 0; c < WrClients; c++) wcmds[c].delete();
    end
    make_lists();
    make_jobs();
    expect_reads();
    if (debug) begin
      for (int c = 0; c < RdClients; c++)
      for (int n = 0; n < rcmds[c].size(); n++)
      $display(
          "read client %0d cmd %0d: addr %h len %0d eop %0d bad %0d job %0d/%0d",
          c,
          n,
          rcmds[c][n].addr,
          rcmds[c][n].len,
          rcmds[c][n].eop,
          rcmds[c][n].bad,
          rcmds[c][n].job,
          rcmds[c][n].tag_on
      );
      for (int c = 0; c < WrClients; c++)
      for (int n = 0; n < wcmds[c].size(); n++)
      $display(
          "write client %0d cmd %0d: addr %h len %0d bad %0d job %0d/%0d",
          c,
          n,
          wcmds[c][n].addr,
          wcmds[c][n].len,
          wcmds[c][n].bad,
          wcmds[c][n].job,
          wcmds[c][n].tag_on
      );
      for (int p = 0; p < Ports; p++)
      foreach (scmds[p][n])
      $display(
          "port %0d list %0d: addr %h cnt %0d bad %0d job %0d",
          p,
          n,
          scmds[p][n].addr,
          scmds[p][n].cnt,
          scmds[p][n].bad,
          scmds[p][n].job
      );
      $display("short job %0d", short_job);
    end

    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    // every job starts clean
    for (int j = 0; j < 16; j++) begin
      job_start_valid <= 1;
      job_start_job   <= j;
      @(posedge clk);
    end
    job_start_valid <= 0;
    @(posedge clk);

    fork
      for (int c = 0; c < RdClients; c++) begin
        automatic int k = c;
        fork
          drive_reads(k);
        join_none
      end
      for (int c = 0; c < WrClients; c++) begin
        automatic int k = c;
        fork
          drive_write_cmds(k);
          drive_write_data(k);
        join_none
      end
      for (int p = 0; p < Ports; p++) begin
        automatic int k = p;
        fork
          drive_lists(k);
        join_none
      end
      if (short_job >= 0) begin
        repeat ($urandom_range(400, 20)) @(posedge clk);
        split_short_valid <= 1;
        split_short_job   <= short_job;
        @(posedge clk);
        split_short_valid <= 0;
        short_sent = 1;
      end
    join_none

    while (!all_done()) @(posedge clk);

    if (mode == ModePerf) begin
      real r_rate;
      real w_rate;
      r_rate = real'(mem.r_beats) / real'(mem.r_last - mem.r_first + 1);
      w_rate = real'(mem.w_beats) / real'(mem.w_last - mem.w_first + 1);
      $display("read beats per cycle %0.3f over %0d cycles, write beats per cycle %0.3f over %0d",
               r_rate, mem.r_last - mem.r_first + 1, w_rate, mem.w_last - mem.w_first + 1);
      if (r_rate < 0.9) fail($sformatf("read rate %0.3f below 0.9", r_rate));
      if (w_rate < 0.85) fail($sformatf("write rate %0.3f below 0.85", w_rate));
    end

    // segments per cycle of each port, from its first segment to its last
    for (int p = 0; p < Ports; p++) begin
      if (seg_count[p] != 0) begin
        real rate;
        rate = real'(seg_count[p]) / real'(seg_last_cycle[p] - seg_first[p] + 1);
        $display("port %0d: %0d segments, %0.3f per cycle", p, seg_count[p], rate);
        if (rate * 100.0 < real'(seg_rate_min))
          fail($sformatf("port %0d segment rate %0.3f below %0d%%", p, rate, seg_rate_min));
      end
    end

    repeat (50) @(posedge clk);

    // a start clears a failed job, which then reads clean data
    if (job_err != 16'd0) begin
      int again;
      rcmd_t r;
      again = -1;
      for (int j = 0; j < 16; j++) begin
        if (job_err[j] && again < 0) again = j;
      end
      job_start_valid <= 1;
      job_start_job   <= again;
      @(posedge clk);
      job_start_valid <= 0;
      @(posedge clk);
      @(posedge clk);
      if (job_err[again]) fail($sformatf("job %0d still failed after its start", again));
      fails[again] = 0;
      r.addr = 64'h1_0000_1003;
      r.len = 300;
      r.job = again;
      r.tag_on = 1;
      r.eop = 1;
      r.bad = 0;
      for (int i = 0; i < r.len; i++) begin
        xbyte_t x;
        x.val = mem.pattern(r.addr + i);
        x.may_err = 0;
        x.last = (i == r.len - 1);
        expect_rd[0].push_back(x);
      end
      drive_one_read(0, r);
      while (expect_rd[0].size() != 0) @(posedge clk);
      repeat (50) @(posedge clk);
    end

    if (job_busy != 16'd0) fail($sformatf("jobs still busy at the end: %h", job_busy));
    for (int j = 0; j < 16; j++) begin
      if (job_err[j] != fails[j])
        fail($sformatf("job %0d err %0d expected %0d", j, job_err[j], fails[j]));
    end
    if (mem.errors != 0) fail($sformatf("%0d memory protocol errors", mem.errors));
    if (mem.reads_max < peak_min)
      fail($sformatf("read bursts outstanding peaked at %0d, below %0d", mem.reads_max, peak_min));
    if (mode == ModeClean || mode == ModePerf || mode == ModeWide || mode == ModeLists) begin
      if (err_beats + err_dones + err_segs != 0 || job_err != 0) fail("error seen in a clean run");
    end
    $display("reads max %0d, writes max %0d outstanding, %0d r beats, %0d w beats, %0d cycles",
             mem.reads_max, mem.writes_max, mem.r_beats, mem.w_beats, cycle);
    $display(
        "local reads %0d, local writes %0d, err beats %0d, err dones %0d, err segs %0d, spills %0d",
        local_reads, local_writes, err_beats, err_dones, err_segs, spills);
    $display("failed jobs %b", job_err);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule

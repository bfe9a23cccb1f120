// covers: REQ-IF-005 REQ-IF-010 REQ-IF-011 REQ-IF-012 REQ-IF-022 REQ-IF-023 REQ-IF-030 REQ-IF-031 REQ-IF-032 REQ-IF-033 REQ-IF-034 REQ-IF-035 REQ-IF-036 REQ-IF-070 REQ-CALL-011 REQ-CALL-012 REQ-HOST-001 REQ-HOST-002 REQ-HOST-003 REQ-HOST-004 REQ-HOST-005 REQ-HOST-006 REQ-HOST-007 REQ-HOST-008 REQ-HOST-009 REQ-HOST-010 REQ-HOST-011 REQ-HOST-012 REQ-HOST-013 REQ-HOST-014 REQ-HOST-015 REQ-HOST-016 REQ-HOST-017 REQ-HOST-018 REQ-HOST-019 REQ-HOST-020 REQ-HOST-023 REQ-HOST-024 REQ-HOST-025 REQ-HOST-026 REQ-HOST-027
module tb_en_host;

  `include "en_defs.vh"

  localparam int MaxCycles = 200000;
  localparam int Credits = 4;
  localparam int MaxCmds = 1024;

  // command outcomes played by the tier and stripe models
  localparam int EndTier = 0;
  localparam int EndStripe = 1;
  localparam int EndNone = 2;
  localparam int EndRead = 3;

  logic clk;
  logic rst_n;

  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic treg_valid;
  logic treg_write;
  logic [15:0] treg_addr;
  logic [31:0] treg_wdata;
  logic treg_done;
  logic [31:0] treg_rdata;
  logic treg_err;
  logic creg_valid;
  logic creg_write;
  logic [15:0] creg_addr;
  logic [31:0] creg_wdata;
  logic creg_done;
  logic [31:0] creg_rdata;
  logic creg_err;
  logic job_start_valid;
  logic [3:0] job_start_job;
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  logic [63:0] rd_cmd_addr;
  logic [23:0] rd_cmd_len;
  logic [3:0] rd_cmd_job;
  logic rd_cmd_tagged;
  logic rd_cmd_eop;
  logic rd_dat_valid;
  logic [511:0] rd_dat_data;
  logic [6:0] rd_dat_bytes;
  logic rd_dat_eop;
  logic rd_dat_err;
  logic rd_credit;
  logic adm_valid;
  logic adm_ready;
  logic [3:0] adm_job;
  logic [5:0] adm_queue;
  logic [31:0] adm_len;
  logic [63:0] adm_ctime;
  logic [5:0] adm_policy;
  logic [63:0] adm_sgl;
  logic [15:0] adm_sglcnt;
  logic [63:0] adm_rec;
  logic gadm_valid;
  logic gadm_ready;
  logic [3:0] gadm_job;
  logic [5:0] gadm_queue;
  logic [7:0] gadm_op;
  logic [63:0] gadm_rec;
  logic [63:0] gadm_sgl;
  logic [15:0] gadm_sglcnt;
  logic [19:0] gadm_erase;
  logic [63:0] gadm_aux;
  logic [31:0] gadm_auxlen;
  logic gcpl_valid;
  logic gcpl_ready;
  logic [3:0] gcpl_job;
  logic [7:0] gcpl_status;
  logic [1:0] gcpl_tier;
  logic [2:0] gcpl_profile;
  logic [1:0] gcpl_unit;
  logic [3:0] gcpl_pool;
  logic [31:0] gcpl_clen;
  logic [31:0] gcpl_len;
  logic [63:0] gcpl_result;
  logic gcpl_rel;
  logic tcpl_valid;
  logic tcpl_ready;
  logic [3:0] tcpl_job;
  logic [7:0] tcpl_status;
  logic scpl_valid;
  logic scpl_ready;
  logic [3:0] scpl_job;
  logic [1:0] scpl_tier;
  logic [2:0] scpl_profile;
  logic [1:0] scpl_unit;
  logic [3:0] scpl_pool;
  logic [4:0] scpl_k;
  logic [2:0] scpl_m;
  logic [31:0] scpl_clen;
  logic [15:0] job_busy;
  logic [15:0] job_err;
  logic [3:0] hfc_busy;
  logic [2:0] hfd_busy;
  logic jrel_valid;
  logic [3:0] jrel_job;
  logic jrel_abort;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  logic [63:0] wr_cmd_addr;
  logic [12:0] wr_cmd_len;
  logic [3:0] wr_cmd_job;
  logic wr_cmd_tagged;
  logic wr_dat_valid;
  logic wr_dat_ready;
  logic [255:0] wr_dat_data;
  logic wr_dat_last;
  logic wr_done_valid;
  logic wr_done_err;

  en_host dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .treg_valid     (treg_valid),
      .treg_write     (treg_write),
      .treg_addr      (treg_addr),
      .treg_wdata     (treg_wdata),
      .treg_done      (treg_done),
      .treg_rdata     (treg_rdata),
      .treg_err       (treg_err),
      .creg_valid     (creg_valid),
      .creg_write     (creg_write),
      .creg_addr      (creg_addr),
      .creg_wdata     (creg_wdata),
      .creg_done      (creg_done),
      .creg_rdata     (creg_rdata),
      .creg_err       (creg_err),
      .job_start_valid(job_start_valid),
      .job_start_job  (job_start_job),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd_addr    (rd_cmd_addr),
      .rd_cmd_len     (rd_cmd_len),
      .rd_cmd_job     (rd_cmd_job),
      .rd_cmd_tagged  (rd_cmd_tagged),
      .rd_cmd_eop     (rd_cmd_eop),
      .rd_dat_valid   (rd_dat_valid),
      .rd_dat_data    (rd_dat_data),
      .rd_dat_bytes   (rd_dat_bytes),
      .rd_dat_eop     (rd_dat_eop),
      .rd_dat_err     (rd_dat_err),
      .rd_credit      (rd_credit),
      .adm_valid      (adm_valid),
      .adm_ready      (adm_ready),
      .adm_job        (adm_job),
      .adm_queue      (adm_queue),
      .adm_len        (adm_len),
      .adm_ctime      (adm_ctime),
      .adm_policy     (adm_policy),
      .adm_sgl        (adm_sgl),
      .adm_sglcnt     (adm_sglcnt),
      .adm_rec        (adm_rec),
      .tcpl_valid     (tcpl_valid),
      .tcpl_ready     (tcpl_ready),
      .tcpl_job       (tcpl_job),
      .tcpl_status    (tcpl_status),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl_job       (scpl_job),
      .scpl_tier      (scpl_tier),
      .scpl_profile   (scpl_profile),
      .scpl_unit      (scpl_unit),
      .scpl_pool      (scpl_pool),
      .scpl_k         (scpl_k),
      .scpl_m         (scpl_m),
      .scpl_clen      (scpl_clen),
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
      .job_busy       (job_busy),
      .job_err        (job_err),
      .hfc_busy       (hfc_busy),
      .hfd_busy       (hfd_busy),
      .jrel_valid     (jrel_valid),
      .jrel_job       (jrel_job),
      .jrel_abort     (jrel_abort),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (wr_cmd_ready),
      .wr_cmd_addr    (wr_cmd_addr),
      .wr_cmd_len     (wr_cmd_len),
      .wr_cmd_job     (wr_cmd_job),
      .wr_cmd_tagged  (wr_cmd_tagged),
      .wr_dat_valid   (wr_dat_valid),
      .wr_dat_ready   (wr_dat_ready),
      .wr_dat_data    (wr_dat_data),
      .wr_dat_last    (wr_dat_last),
      .wr_done_valid  (wr_done_valid),
      .wr_done_err    (wr_done_err)
  );

  // clock, reset and watchdog
  longint cycle;

  initial begin
    treg_done = 1'b0;
    creg_done = 1'b0;
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: test ran past %0d cycles", MaxCycles);
  end

  // host memory, byte addressed
  bit [7:0] mem[longint unsigned];

  function automatic bit [511:0] mem_line(longint unsigned addr);
    bit [511:0] line;
    for (int b = 0; b < 64; b++) line[b*8+:8] = mem.exists(addr + b) ? mem[addr+b] : 8'h00;
    return line;
  endfunction

  // queue layout used by every case
  function automatic longint unsigned sq_base(int q);
    return 64'h0000_0010_0000_0000 + 64'h10_0000 * q;
  endfunction

  function automatic longint unsigned cq_base(int q);
    return 64'h0000_0020_0000_0000 + 64'h10_0000 * q;
  endfunction

  function automatic longint unsigned msi_addr(int q);
    return 64'h0000_0030_0000_0000 + 64'h100 * q + 4;
  endfunction

  // commands
  typedef struct {
    int queue;
    int index;
    bit [15:0] cmd_id;
    bit [7:0] opcode;
    bit [63:0] len;
    bit [31:0] sglcnt;
    bit [63:0] rec;
    bit [19:0] erase;
    bit [63:0] aux;
    bit [31:0] auxlen;
    bit [7:0] read_status;
    bit read_rel;
    bit [5:0] policy;
    int end_kind;
    bit [7:0] tier_status;
    bit dma_err;
    int delay;
    int busy_tail;
    bit invalid;
  } cmd_t;

  cmd_t cmds[MaxCmds];
  bit read_idle[MaxCmds];
  int ncmds;
  int q_size[64];
  int q_tail[64];
  int exp_cpl[64][$];
  bit q_tolerant[64];
  int q_cq_next[64];
  bit q_phase[64];
  int q_cq_writes[64];
  int q_cq_done[64];
  int q_fetches[64];
  int q_msis[64];
  int q_since_msi[64];
  longint q_first_done[64];
  int q_coal_count[64];
  int q_coal_time[64];
  int fetch_order[$];
  int errors;

  function automatic bit [63:0] sgl_key(int c);
    return 64'h5000_0000_0000_0000 | c;
  endfunction

  // place command c in its queue's ring
  task automatic put_cmd(int c);
    bit [511:0] e;
    longint unsigned addr;
    e = '0;
    e[EN_SQE_OPCODE+:8] = cmds[c].opcode;
    e[EN_SQE_POLICY+:8] = {2'b00, cmds[c].policy};
    e[EN_SQE_CMDID+:16] = cmds[c].cmd_id;
    e[EN_SQE_LEN+:64] = cmds[c].len;
    e[EN_SQE_CTIME+:64] = 64'h1234_0000_0000_0000 | c;
    e[EN_SQE_SGL+:64] = sgl_key(c);
    e[EN_SQE_SGLCNT+:32] = cmds[c].sglcnt;
    e[EN_SQE_REC+:64] = cmds[c].rec;
    e[EN_SQE_ERASE+:32] = {12'd0, cmds[c].erase};
    e[EN_SQE_AUX+:64] = cmds[c].aux;
    e[EN_SQE_AUXLEN+:32] = cmds[c].auxlen;
    addr = sq_base(cmds[c].queue) + 64 * cmds[c].index;
    for (int b = 0; b < 64; b++) mem[addr+b] = e[b*8+:8];
  endtask

  // a well-formed put with a scripted end
  function automatic int new_cmd(int q, int end_kind, int delay);
    int c;
    c = ncmds++;
    cmds[c].queue = q;
    cmds[c].index = q_tail[q];
    q_tail[q] = (q_tail[q] + 1) % (1 << q_size[q]);
    cmds[c].cmd_id = 16'hA000 + c[15:0];
    cmds[c].opcode = EN_OP_PUT;
    cmds[c].len = 64'd1000 + c;
    cmds[c].sglcnt = 32'd1 + (c % 7);
    cmds[c].rec = 64'h0000_0040_0000_0000 + 64'h200 * c;
    cmds[c].policy = c[5:0];
    cmds[c].end_kind = end_kind;
    cmds[c].tier_status = EN_ST_NO_BUFFER;
    cmds[c].dma_err = 1'b0;
    cmds[c].delay = delay;
    cmds[c].busy_tail = $urandom_range(0, 20);
    cmds[c].invalid = 1'b0;
    cmds[c].erase = 20'h0;
    cmds[c].aux = 64'h0000_0050_0000_0000 + 64'h400 * c;
    cmds[c].auxlen = 32'd3 + c;
    cmds[c].read_status = EN_ST_OK;
    cmds[c].read_rel = 1'b0;
    exp_cpl[q].push_back(c);
    return c;
  endfunction

  function automatic bit [63:0] read_result(int c);
    return {32'hC0DE_0000 | c, 12'd0, cmds[c].erase};
  endfunction

  // expected cq entry of command c
  function automatic bit [255:0] expect_entry(int c, bit phase);
    bit [255:0] e;
    bit [  7:0] status;
    e = '0;
    if (cmds[c].invalid) status = EN_ST_INVALID;
    else if (cmds[c].end_kind == EndTier) status = cmds[c].tier_status;
    else if (cmds[c].end_kind == EndRead) status = cmds[c].read_status;
    else status = cmds[c].dma_err ? EN_ST_DMA_ERROR : EN_ST_OK;
    e[EN_CQE_CMDID+:16] = cmds[c].cmd_id;
    e[EN_CQE_STATUS+:8] = status;
    e[EN_CQE_PHASE+:8]  = {7'd0, phase};
    e[EN_CQE_SQIDX+:16] = cmds[c].index[15:0];
    e[EN_CQE_QUEUE+:8]  = cmds[c].queue[7:0];
    if (!cmds[c].invalid && cmds[c].end_kind == EndStripe) begin
      e[EN_CQE_TIER+:8] = c % 4;
      e[EN_CQE_PROFILE+:8] = c % 8;
      e[EN_CQE_UNIT+:8] = c % 3;
      e[EN_CQE_POOL+:8] = c % 16;
      e[EN_CQE_CLEN+:32] = 32'd500 + c;
      e[EN_CQE_RESULT+:8] = 1 + c % 16;
      e[EN_CQE_RESULT+8+:8] = c % 5;
    end
    e[EN_CQE_LEN+:32] = cmds[c].len[31:0];
    if (!cmds[c].invalid && cmds[c].end_kind == EndRead) begin
      e[EN_CQE_TIER+:8] = (c + 1) % 4;
      e[EN_CQE_PROFILE+:8] = (c + 2) % 8;
      e[EN_CQE_UNIT+:8] = (c + 1) % 3;
      e[EN_CQE_POOL+:8] = (c + 5) % 16;
      e[EN_CQE_CLEN+:32] = 32'd7000 + c;
      e[EN_CQE_RESULT+:64] = read_result(c);
      e[EN_CQE_LEN+:32] = 32'd9000 + c;
    end
    return e;
  endfunction

  // axi4-lite tasks
  task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
                            output bit [1:0] resp);
    int order;
    bit aw_done;
    bit w_done;
    order = $urandom_range(0, 2);
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_bready  = 1'b1;
    s_axil_awvalid = (order != 2);
    s_axil_wvalid  = (order != 1);
    while (s_axil_awvalid || s_axil_wvalid) begin
      @(posedge clk);
      aw_done = s_axil_awvalid && s_axil_awready;
      w_done  = s_axil_wvalid && s_axil_wready;
      @(negedge clk);
      if (aw_done) begin
        s_axil_awvalid = 1'b0;
        if (order == 1) s_axil_wvalid = 1'b1;
      end
      if (w_done) begin
        s_axil_wvalid = 1'b0;
        if (order == 2) s_axil_awvalid = 1'b1;
      end
    end
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    @(negedge clk);
  endtask

  task automatic reg_write(input bit [15:0] addr, input bit [31:0] data,
                           input bit [1:0] want = EN_RESP_OKAY);
    bit [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    if (resp !== want) begin
      $error("write 0x%04h = 0x%08h: response %0d, expected %0d", addr, data, resp, want);
      errors++;
    end
  endtask

  task automatic axil_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
  endtask

  task automatic reg_check(input bit [15:0] addr, input bit [31:0] want, input bit [31:0] mask = '1,
                           input bit [1:0] want_resp = EN_RESP_OKAY);
    bit [31:0] data;
    bit [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== want_resp || (data & mask) !== (want & mask)) begin
      $error("read 0x%04h: 0x%08h resp %0d, expected 0x%08h resp %0d", addr, data, resp, want,
             want_resp);
      errors++;
    end
  endtask

  task automatic reg_read(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(addr, data, resp);
  endtask

  function automatic bit [15:0] qreg(int q, bit [5:0] offset);
    return EN_R_Q_BASE + 16'h40 * q + offset;
  endfunction

  // program a queue, leave it disabled
  task automatic setup_queue(int q, int size, int weight = 1, int coal = 0);
    longint unsigned s;
    longint unsigned c;
    longint unsigned m;
    s = sq_base(q);
    c = cq_base(q);
    m = msi_addr(q);
    q_size[q] = size;
    q_tail[q] = 0;
    q_cq_next[q] = 0;
    q_phase[q] = 1'b1;
    reg_write(qreg(q, EN_RQ_SQ_LO), s[31:0]);
    reg_write(qreg(q, EN_RQ_SQ_HI), s[63:32]);
    reg_write(qreg(q, EN_RQ_CQ_LO), c[31:0]);
    reg_write(qreg(q, EN_RQ_CQ_HI), c[63:32]);
    reg_write(qreg(q, EN_RQ_SIZE), size);
    reg_write(qreg(q, EN_RQ_MSI_LO), m[31:0]);
    reg_write(qreg(q, EN_RQ_MSI_HI), m[63:32]);
    reg_write(qreg(q, EN_RQ_MSI_DATA), 32'hC0DE_0000 + q);
    reg_write(qreg(q, EN_RQ_COAL), coal);
    q_coal_count[q] = coal & 8'hFF;
    q_coal_time[q]  = coal >> 8;
    reg_write(qreg(q, EN_RQ_CTRL), {16'd0, weight[7:0], 8'h01});
  endtask

  task automatic ring_doorbell(int q);
    reg_write(qreg(q, EN_RQ_SQ_TAIL), q_tail[q]);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // wait until every strict queue has all its completions, and the block is idle
  task automatic wait_done(int limit = 60000);
    bit [31:0] jobs;
    bit busy;
    int start;
    start = cycle;
    do begin
      wait_cycles(50);
      busy = 0;
      for (int q = 0; q < 64; q++) if (!q_tolerant[q] && exp_cpl[q].size() != 0) busy = 1;
      reg_read(EN_R_JOBS, jobs);
      if (jobs != 0) busy = 1;
      if (cycle - start > limit) begin
        $error("completions still missing after %0d cycles", limit);
        errors++;
        for (int q = 0; q < 64; q++)
        if (exp_cpl[q].size() != 0) $display("queue %0d: %0d missing", q, exp_cpl[q].size());
        break;
      end
    end while (busy);
    wait_cycles(20);
  endtask

  // models

  // forwarded register owners
  always @(posedge clk) begin
    treg_done <= 1'b0;
    creg_done <= 1'b0;
    // the request is copied before the fork, as Verilator may start the branch after the update
    if (treg_valid) begin
      automatic bit [15:0] a = treg_addr;
      automatic bit w = treg_write;
      fork
        begin
          repeat ($urandom_range(1, 6)) @(posedge clk);
          treg_done  <= 1'b1;
          treg_rdata <= {16'h7000, a};
          treg_err   <= (a == 16'h3FFC) && w;
        end
      join_none
    end
    if (creg_valid) begin
      automatic bit [15:0] a = creg_addr;
      fork
        begin
          repeat ($urandom_range(1, 6)) @(posedge clk);
          creg_done  <= 1'b1;
          creg_rdata <= {16'h6000, a};
          creg_err   <= (a == 16'h47FC);
        end
      join_none
    end
  end

  // read client model
  int rd_ready_pct = 70;
  int rd_lat_min = 3;
  int rd_lat_max = 40;
  bit rd_hold = 0;
  int rd_release = 0;
  int rd_credits;
  longint rd_err_addr[$];
  int q_landed[64];
  longint q_err_beat[64];
  typedef struct {
    longint due;
    longint unsigned addr;
  } rd_t;
  rd_t rd_pending[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_credits   <= Credits;
      rd_dat_valid <= 1'b0;
      rd_cmd_ready <= 1'b0;
    end else begin
      automatic int credits = rd_credits + rd_credit;
      rd_dat_valid <= 1'b0;
      if (rd_cmd_valid && rd_cmd_ready) begin
        automatic rd_t r;
        automatic int  q = (rd_cmd_addr - 64'h0000_0010_0000_0000) / 64'h10_0000;
        if (rd_cmd_len != 64 || rd_cmd_addr[5:0] != 0 || !rd_cmd_eop || rd_cmd_tagged) begin
          $error("sq fetch command addr 0x%h len %0d", rd_cmd_addr, rd_cmd_len);
          errors++;
        end
        if (rd_cmd_addr < 64'h0000_0010_0000_0000 || rd_cmd_addr >= 64'h0000_0011_0000_0000) begin
          $error("read outside the rings at 0x%h", rd_cmd_addr);
          errors++;
        end
        r.due = cycle + $urandom_range(rd_lat_min, rd_lat_max);
        if (rd_pending.size() != 0 && rd_pending[$].due > r.due) r.due = rd_pending[$].due;
        r.addr = rd_cmd_addr;
        rd_pending.push_back(r);
        fetch_order.push_back(q);
        q_fetches[q]++;
      end
      if (rd_pending.size() != 0 && rd_pending[0].due <= cycle && credits > 0 &&
          (!rd_hold || rd_release > 0)) begin
        automatic rd_t r = rd_pending.pop_front();
        automatic int  q = (r.addr - 64'h0000_0010_0000_0000) / 64'h10_0000;
        rd_dat_valid <= 1'b1;
        rd_dat_data  <= mem_line(r.addr);
        rd_dat_bytes <= 7'd64;
        rd_dat_eop   <= 1'b1;
        rd_dat_err   <= 1'b0;
        foreach (rd_err_addr[i]) begin
          if (rd_err_addr[i] == r.addr) begin
            rd_dat_err <= 1'b1;
            q_err_beat[q] = cycle + 1;
          end
        end
        q_landed[q]++;
        if (rd_hold) rd_release--;
        credits--;
      end
      rd_credits <= credits;
      if (credits > Credits) begin
        $error("credit returned beyond the start count");
        errors++;
      end
      rd_cmd_ready <= ($urandom_range(0, 99) < rd_ready_pct);
    end
  end

  // write client model
  int wr_ready_pct = 70;
  longint wr_err_addr[$];
  // with an offset set, a failing cq write gives its done that many cycles after a commit of its
  // queue
  int wr_err_offset = -1;
  longint q_commit_at[64];
  longint q_cqerr_done[64];
  typedef struct {
    longint unsigned addr;
    int len;
  } wc_t;
  typedef struct {
    longint due;
    bit err;
    longint unsigned addr;
    int len;
    bit [255:0] data;
  } wd_t;
  wc_t wr_cmds[$];
  bit [255:0] wr_words[$];
  wd_t wr_pending[$];

  task automatic check_write(wc_t c, bit [255:0] d, output bit err);
    int q;
    bit is_msi;
    err = 0;
    foreach (wr_err_addr[i]) if (wr_err_addr[i] == c.addr) err = 1;
    is_msi = 0;
    for (int m = 0; m < 64; m++) begin
      if (c.addr == msi_addr(m)) begin
        is_msi = 1;
        if (c.len != 4 || d[31:0] != 32'hC0DE_0000 + m) begin
          $error("msi of queue %0d: len %0d data 0x%h", m, c.len, d[31:0]);
          errors++;
        end
        if (q_since_msi[m] == 0) begin
          $error("msi of queue %0d with no new completion", m);
          errors++;
        end else if (q_since_msi[m] < q_coal_count[m] &&
                     cycle - q_first_done[m] < q_coal_time[m]) begin
          $error("msi of queue %0d early: %0d entries, %0d cycles", m, q_since_msi[m],
                 cycle - q_first_done[m]);
          errors++;
        end
        q_msis[m]++;
        q_since_msi[m] = 0;
      end
    end
    if (is_msi) return;
    q = (c.addr - 64'h0000_0020_0000_0000) / 64'h10_0000;
    if (c.addr < 64'h0000_0020_0000_0000 || q >= 64 || c.len != 32) begin
      $error("write to 0x%h len %0d is neither a cq entry nor an msi", c.addr, c.len);
      errors++;
      return;
    end
    if (c.addr != cq_base(q) + 32 * q_cq_next[q]) begin
      $error("queue %0d: cq entry at index %0d, expected %0d", q, (c.addr - cq_base(q)) / 32,
             q_cq_next[q]);
      errors++;
    end
    if (exp_cpl[q].size() == 0) begin
      $error("queue %0d: unexpected cq entry 0x%h", q, d);
      errors++;
    end else begin
      automatic int cm = exp_cpl[q].pop_front();
      automatic bit [255:0] want = expect_entry(cm, q_phase[q]);
      if (!cmds[cm].invalid && cmds[cm].end_kind == EndRead && !read_idle[cm]) begin
        $error("queue %0d cq entry of command %0d while en_dma is busy with it", q, cm);
        errors++;
      end
      if (d !== want) begin
        $error("queue %0d cq entry of command %0d:\n got  %h\n want %h", q, cm, d, want);
        errors++;
      end
    end
    q_cq_writes[q]++;
    q_cq_next[q] = (q_cq_next[q] + 1) % (1 << q_size[q]);
    if (q_cq_next[q] == 0) q_phase[q] = !q_phase[q];
  endtask

  function automatic bit wr_held(wd_t w);
    int q;
    q = (w.addr - 64'h0000_0020_0000_0000) / 64'h10_0000;
    if (!w.err || w.len != 32 || wr_err_offset < 0 || q < 0 || q >= 64) return 0;
    return cycle + 1 - q_commit_at[q] != wr_err_offset;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      wr_cmd_ready  <= 1'b0;
      wr_dat_ready  <= 1'b0;
    end else begin
      wr_done_valid <= 1'b0;
      if (dut.u_fetch.commit) q_commit_at[dut.u_fetch.queue_s4] = cycle;
      if (wr_cmd_valid && wr_cmd_ready) begin
        automatic wc_t c;
        c.addr = wr_cmd_addr;
        c.len  = wr_cmd_len;
        if (wr_cmd_tagged) begin
          $error("ring write tagged to a job");
          errors++;
        end
        wr_cmds.push_back(c);
      end
      if (wr_dat_valid && wr_dat_ready) begin
        if (!wr_dat_last) begin
          $error("ring write word without last");
          errors++;
        end
        wr_words.push_back(wr_dat_data);
      end
      if (wr_cmds.size() != 0 && wr_words.size() != 0) begin
        automatic wd_t w;
        automatic wc_t c = wr_cmds.pop_front();
        automatic bit [255:0] d = wr_words.pop_front();
        automatic bit err;
        check_write(c, d, err);
        w.due = cycle + $urandom_range(2, 30);
        if (wr_pending.size() != 0 && wr_pending[$].due > w.due) w.due = wr_pending[$].due;
        w.err  = err;
        w.addr = c.addr;
        w.len  = c.len;
        w.data = d;
        wr_pending.push_back(w);
      end
      if (wr_pending.size() != 0 && wr_pending[0].due <= cycle && !wr_held(wr_pending[0])) begin
        automatic wd_t w = wr_pending.pop_front();
        automatic int  q = (w.addr - 64'h0000_0020_0000_0000) / 64'h10_0000;
        wr_done_valid <= 1'b1;
        wr_done_err   <= w.err;
        if (w.err && w.len == 32 && q >= 0 && q < 64) q_cqerr_done[q] = cycle + 1;
        if (!w.err) for (int b = 0; b < w.len; b++) mem[w.addr+b] = w.data[b*8+:8];
        if (w.len == 32 && !w.err && q >= 0 && q < 64) begin
          q_cq_done[q]++;
          if (q_since_msi[q] == 0) q_first_done[q] = cycle;
          q_since_msi[q]++;
        end
      end
      wr_cmd_ready <= ($urandom_range(0, 99) < wr_ready_pct);
      wr_dat_ready <= ($urandom_range(0, 99) < wr_ready_pct);
    end
  end

  // tier and stripe models
  int adm_ready_pct = 80;
  int job_cmd[16];
  bit job_live[16];
  bit job_released[16];
  bit job_tcpl[16];
  bit job_ended[16];
  int adm_count;
  longint adm_at[MaxCmds];
  int jrel_count;
  int jrel_expected;
  int tcpl_q[$];
  int scpl_q[$];
  bit hold_ends;
  int busy_left[16];
  int busy_cmd[16];

  // read-path model
  int gadm_ready_pct = 70;
  int gadm_count;
  int gcpl_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_ready <= 1'b0;
      gadm_ready <= 1'b0;
      tcpl_valid <= 1'b0;
      scpl_valid <= 1'b0;
      gcpl_valid <= 1'b0;
      job_busy <= 16'd0;
      for (int j = 0; j < 16; j++) busy_left[j] = 0;
      job_err <= 16'd0;
      for (int j = 0; j < 16; j++) job_live[j] = 0;
    end else begin
      // busy tails are counted here and not in forked branches, because Verilator lets
      // nonblocking writes of different processes to one packed vector overwrite each other
      for (int j = 0; j < 16; j++) begin
        if (busy_left[j] > 0) begin
          busy_left[j]--;
          if (busy_left[j] == 0) begin
            job_busy[j] <= 1'b0;
            if (busy_cmd[j] >= 0) read_idle[busy_cmd[j]] = 1;
          end
        end
      end

      if (job_start_valid) begin
        if (job_live[job_start_job] && !job_ended[job_start_job]) begin
          $error("job_start of job %0d already in flight", job_start_job);
          errors++;
        end
        job_err[job_start_job] <= 1'b0;
      end

      if (adm_valid && adm_ready) begin
        automatic int c = int'(adm_sgl[31:0]);
        automatic int job = adm_job;
        adm_count++;
        if (c < MaxCmds) adm_at[c] = cycle;
        if (adm_sgl != sgl_key(
                c
            ) || c >= ncmds || cmds[c].invalid || adm_queue != cmds[c].queue || adm_len !=
                cmds[c].len[31:0] || adm_policy != cmds[c].policy || adm_sglcnt != cmds[c].sglcnt[
                15:0] || adm_rec != cmds[c].rec || adm_ctime != (64'h1234_0000_0000_0000 | c)) begin
          $error("admission of job %0d does not match command %0d", adm_job, c);
          errors++;
        end else begin
          job_cmd[adm_job] = c;
          job_live[adm_job] = 1;
          job_ended[adm_job] = 0;
          job_released[adm_job] = 0;
          job_busy[adm_job] <= 1'b1;
          if (cmds[c].end_kind != EndNone)
            fork
              begin
                automatic int jj = job;
                automatic int cc = c;
                repeat (cmds[cc].delay) @(posedge clk);
                while (hold_ends) @(posedge clk);
                if (cmds[cc].end_kind == EndTier) tcpl_q.push_back(jj);
                else scpl_q.push_back(jj);
              end
            join_none
        end
      end
      adm_ready <= ($urandom_range(0, 99) < adm_ready_pct);

      if (gadm_valid && gadm_ready) begin
        automatic int c = int'(gadm_sgl[31:0]);
        automatic int job = gadm_job;
        gadm_count++;
        if (c < MaxCmds) adm_at[c] = cycle;
        if (gadm_sgl != sgl_key(
                c
            ) || c >= ncmds || cmds[c].invalid || cmds[c].end_kind != EndRead ||
            gadm_queue != cmds[c].queue || gadm_op != cmds[c].opcode ||
            gadm_rec != cmds[c].rec || gadm_sglcnt != cmds[c].sglcnt[15:0] ||
            gadm_erase != cmds[c].erase || gadm_aux != cmds[c].aux ||
            gadm_auxlen != cmds[c].auxlen) begin
          $error("read admission of job %0d does not match command %0d", gadm_job, c);
          errors++;
        end else begin
          job_cmd[gadm_job] = c;
          job_live[gadm_job] = 1;
          job_ended[gadm_job] = 0;
          job_released[gadm_job] = 0;
          job_tcpl[gadm_job] = 0;
          read_idle[c] = 0;
          job_busy[gadm_job] <= 1'b1;
          fork
            begin
              automatic int jj = job;
              automatic int cc = c;
              repeat (cmds[cc].delay) @(posedge clk);
              while (hold_ends) @(posedge clk);
              gcpl_q.push_back(jj);
            end
          join_none
        end
      end
      gadm_ready <= ($urandom_range(0, 99) < gadm_ready_pct);

      if (gcpl_valid && gcpl_ready) begin
        automatic int jj = gcpl_job;
        automatic int cc = job_cmd[jj];
        if (cmds[cc].read_rel) jrel_expected++;
        else job_ended[jj] = 1;
        busy_left[jj] = 1 + cmds[cc].busy_tail;
        busy_cmd[jj]  = cc;
      end
      if (!gcpl_valid || gcpl_ready) begin
        if (gcpl_q.size() != 0 && $urandom_range(0, 3) != 0) begin
          automatic int jj = gcpl_q.pop_front();
          automatic int cc = job_cmd[jj];
          gcpl_valid   <= 1'b1;
          gcpl_job     <= jj;
          gcpl_status  <= cmds[cc].read_status;
          gcpl_tier    <= (cc + 1) % 4;
          gcpl_profile <= (cc + 2) % 8;
          gcpl_unit    <= (cc + 1) % 3;
          gcpl_pool    <= (cc + 5) % 16;
          gcpl_clen    <= 32'd7000 + cc;
          gcpl_len     <= 32'd9000 + cc;
          gcpl_result  <= read_result(cc);
          gcpl_rel     <= cmds[cc].read_rel;
        end else gcpl_valid <= 1'b0;
      end

      if (tcpl_valid && tcpl_ready) begin
        job_tcpl[tcpl_job]  = 1;
        job_ended[tcpl_job] = 1;
        job_busy[tcpl_job] <= 1'b0;
        tcpl_valid <= 1'b0;
      end
      if (!tcpl_valid || tcpl_ready) begin
        if (tcpl_q.size() != 0 && $urandom_range(0, 3) != 0) begin
          automatic int jj = tcpl_q.pop_front();
          tcpl_valid  <= 1'b1;
          tcpl_job    <= jj;
          tcpl_status <= cmds[job_cmd[jj]].tier_status;
        end else tcpl_valid <= 1'b0;
      end

      if (scpl_valid && scpl_ready) begin
        automatic int jj = scpl_job;
        automatic int cc = job_cmd[jj];
        job_tcpl[jj] = 0;
        jrel_expected++;
        if (cmds[cc].dma_err) job_err[jj] <= 1'b1;
        busy_left[jj] = 1 + cmds[cc].busy_tail;
        busy_cmd[jj]  = -1;
      end
      if (!scpl_valid || scpl_ready) begin
        if (scpl_q.size() != 0 && $urandom_range(0, 3) != 0) begin
          automatic int jj = scpl_q.pop_front();
          automatic int cc = job_cmd[jj];
          scpl_valid   <= 1'b1;
          scpl_job     <= jj;
          scpl_tier    <= cc % 4;
          scpl_profile <= cc % 8;
          scpl_unit    <= cc % 3;
          scpl_pool    <= cc % 16;
          scpl_k       <= 1 + cc % 16;
          scpl_m       <= cc % 5;
          scpl_clen    <= 32'd500 + cc;
        end else scpl_valid <= 1'b0;
      end

      if (jrel_valid) begin
        jrel_count++;
        if (!job_live[jrel_job] || job_tcpl[jrel_job] || job_released[jrel_job]) begin
          $error("jrel of job %0d that took no buffers or was released", jrel_job);
          errors++;
        end else if (job_busy[jrel_job]) begin
          $error("jrel of job %0d while en_dma is busy with it", jrel_job);
          errors++;
        end else if (cmds[job_cmd[jrel_job]].end_kind == EndRead &&
                     (!cmds[job_cmd[jrel_job]].read_rel ||
                      jrel_abort != (cmds[job_cmd[jrel_job]].read_status != EN_ST_OK))) begin
          $error("jrel of read job %0d rel %0d abort %0d", jrel_job,
                 cmds[job_cmd[jrel_job]].read_rel, jrel_abort);
          errors++;
        end else if (cmds[job_cmd[jrel_job]].end_kind != EndRead &&
                     jrel_abort != cmds[job_cmd[jrel_job]].dma_err) begin
          $error("jrel of job %0d abort %0d", jrel_job, jrel_abort);
          errors++;
        end
        job_released[jrel_job] = 1;
        job_ended[jrel_job] = 1;
      end
    end
  end

  // protocol watch on the forwarded and job pulses
  always @(posedge clk) begin
    if (rst_n && treg_valid && creg_valid) begin
      $error("two forwarded accesses at once");
      errors++;
    end
  end

  // RING_ERROR of every queue as first seen set, and after an sq fetch error or a cq write error
  // no command of the queue presented once it is set
  localparam int RingErrorCycles = 4;
  localparam int CqErrorCycles = 3;
  longint q_rerr_at[64];
  bit rd_cmd_held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_held = 0;
      for (int q = 0; q < 64; q++) q_rerr_at[q] = -1;
    end else begin
      for (int q = 0; q < 64; q++) begin
        if (!dut.cpl_q_rerr[q]) q_rerr_at[q] = -1;
        else if (q_rerr_at[q] < 0) q_rerr_at[q] = cycle;
      end
      if (rd_cmd_valid && !rd_cmd_held) begin
        automatic int q = (rd_cmd_addr - 64'h0000_0010_0000_0000) / 64'h10_0000;
        if (q >= 0 && q < 64 && q_rerr_at[q] >= 0 && (q_err_beat[q] >= 0 || q_cqerr_done[q] >= 0))
        begin
          $error("sq fetch of queue %0d presented %0d cycles after RING_ERROR was set", q,
                 cycle - q_rerr_at[q]);
          errors++;
        end
      end
      rd_cmd_held = rd_cmd_valid && !rd_cmd_ready;
    end
  end

  // reset and the first cycle after it
  task automatic do_reset(bit first_access);
    s_axil_awvalid = 0;
    s_axil_wvalid = 0;
    s_axil_arvalid = 0;
    s_axil_bready = 1;
    s_axil_rready = 1;
    s_axil_awprot = 0;
    s_axil_arprot = 0;
    rst_n = 0;
    cycle = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
        rd_cmd_valid || wr_cmd_valid || wr_dat_valid || adm_valid || treg_valid || creg_valid ||
        jrel_valid || job_start_valid || rd_credit) begin
      $error("valid or ready output high during reset");
      errors++;
    end
    rst_n = 1;
    if (first_access) begin
      // a doorbell and a read presented in the first cycle after reset
      s_axil_awaddr  = qreg(0, EN_RQ_SQ_TAIL);
      s_axil_wdata   = 0;
      s_axil_wstrb   = 4'hF;
      s_axil_awvalid = 1;
      s_axil_wvalid  = 1;
      s_axil_araddr  = EN_R_VERSION;
      s_axil_arvalid = 1;
      @(posedge clk);
      if (!s_axil_awready || !s_axil_wready || !s_axil_arready) begin
        $error("access in the first cycle after reset not accepted");
        errors++;
      end
      @(negedge clk);
      s_axil_awvalid = 0;
      s_axil_wvalid  = 0;
      s_axil_arvalid = 0;
      fork
        begin
          do @(posedge clk); while (!s_axil_bvalid);
          if (s_axil_bresp != EN_RESP_OKAY) begin
            $error("first-cycle doorbell refused");
            errors++;
          end
        end
        begin
          do @(posedge clk); while (!s_axil_rvalid);
          if (s_axil_rresp != EN_RESP_OKAY || s_axil_rdata != EN_VERSION) begin
            $error("first-cycle read of VERSION returned 0x%h", s_axil_rdata);
            errors++;
          end
        end
      join
      @(posedge clk);
    end
  endtask

  // cases

  task automatic case_regs();
    bit [1:0] resp;
    // reset values
    reg_check(EN_R_VERSION, EN_VERSION);
    reg_check(EN_R_CTRL, 0);
    reg_check(EN_R_STATUS, 32'h2);
    reg_check(EN_R_JOBS, 0);
    reg_check(EN_R_ARC_BUSY, 0);
    for (int q = 0; q < 64; q += 21) begin
      for (int o = 0; o < 'h3C; o += 4) begin
        if (o == EN_RQ_STATUS) reg_check(qreg(q, o), 32'h6);
        else reg_check(qreg(q, o), 0);
      end
      reg_check(qreg(q, 6'h3C), 0, '1, EN_RESP_SLVERR);
    end
    // read and write back every writable queue register
    reg_write(qreg(5, EN_RQ_SQ_LO), 32'hDEAD_BEFF);
    reg_check(qreg(5, EN_RQ_SQ_LO), 32'hDEAD_BEC0);
    reg_write(qreg(5, EN_RQ_SQ_HI), 32'h1234_5678);
    reg_check(qreg(5, EN_RQ_SQ_HI), 32'h1234_5678);
    reg_write(qreg(5, EN_RQ_CQ_LO), 32'hFFFF_FFFF);
    reg_check(qreg(5, EN_RQ_CQ_LO), 32'hFFFF_FFE0);
    reg_write(qreg(5, EN_RQ_CQ_HI), 32'h8765_4321);
    reg_check(qreg(5, EN_RQ_CQ_HI), 32'h8765_4321);
    reg_write(qreg(5, EN_RQ_SIZE), 5);
    reg_check(qreg(5, EN_RQ_SIZE), 5);
    reg_write(qreg(5, EN_RQ_SIZE), 1, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_SIZE), 13, EN_RESP_SLVERR);
    reg_check(qreg(5, EN_RQ_SIZE), 5);
    reg_write(qreg(5, EN_RQ_MSI_LO), 32'h0000_1237);
    reg_check(qreg(5, EN_RQ_MSI_LO), 32'h0000_1234);
    reg_write(qreg(5, EN_RQ_MSI_HI), 32'hAAAA_5555);
    reg_check(qreg(5, EN_RQ_MSI_HI), 32'hAAAA_5555);
    reg_write(qreg(5, EN_RQ_MSI_DATA), 32'h0BAD_F00D);
    reg_check(qreg(5, EN_RQ_MSI_DATA), 32'h0BAD_F00D);
    reg_write(qreg(5, EN_RQ_COAL), 32'h1234_5608);
    reg_check(qreg(5, EN_RQ_COAL), 32'h1234_5608);
    // doorbells below and at the ring size
    reg_write(qreg(5, EN_RQ_SQ_TAIL), 31);
    reg_check(qreg(5, EN_RQ_SQ_TAIL), 31);
    reg_write(qreg(5, EN_RQ_SQ_TAIL), 32, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_CQ_HEAD), 17);
    reg_check(qreg(5, EN_RQ_CQ_HEAD), 17);
    reg_write(qreg(5, EN_RQ_CQ_HEAD), 32'h1_0000, EN_RESP_SLVERR);
    reg_check(qreg(5, EN_RQ_SQ_TAIL), 31);
    reg_check(qreg(5, EN_RQ_CQ_HEAD), 17);
    // read-only registers
    reg_write(qreg(5, EN_RQ_SQ_HEAD), 1, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_CQ_TAIL), 1, EN_RESP_SLVERR);
    reg_write(EN_R_VERSION, 1, EN_RESP_SLVERR);
    reg_write(EN_R_JOBS, 1, EN_RESP_SLVERR);
    reg_write(EN_R_ARC_BUSY, 32'h7F, EN_RESP_SLVERR);
    reg_check(EN_R_VERSION, EN_VERSION);
    reg_check(EN_R_ARC_BUSY, 0);
    // archive coder activity, each bit in its place
    hfc_busy = 4'b0101;
    hfd_busy = 3'b010;
    reg_check(EN_R_ARC_BUSY, 32'h25);
    hfc_busy = 4'b1010;
    hfd_busy = 3'b101;
    reg_check(EN_R_ARC_BUSY, 32'h5A);
    hfc_busy = 4'b0000;
    hfd_busy = 3'b000;
    reg_check(EN_R_ARC_BUSY, 0);
    // enabled queue refuses base and size writes
    reg_write(qreg(5, EN_RQ_CTRL), 32'h0000_0301);
    reg_check(qreg(5, EN_RQ_CTRL), 32'h0000_0301);
    reg_write(qreg(5, EN_RQ_SQ_LO), 0, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_SQ_HI), 0, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_CQ_LO), 0, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_CQ_HI), 0, EN_RESP_SLVERR);
    reg_write(qreg(5, EN_RQ_SIZE), 4, EN_RESP_SLVERR);
    reg_check(qreg(5, EN_RQ_SQ_HI), 32'h1234_5678);
    reg_check(qreg(5, EN_RQ_SIZE), 5);
    reg_check(qreg(5, EN_RQ_STATUS), 32'h2);
    reg_write(qreg(5, EN_RQ_CTRL), 32'h0000_0302);
    reg_check(qreg(5, EN_RQ_STATUS), 32'h6);
    reg_write(qreg(5, EN_RQ_SIZE), 4);
    reg_check(qreg(5, EN_RQ_SQ_TAIL), 0);
    reg_check(qreg(5, EN_RQ_CQ_HEAD), 0);
    // strobes other than all four
    axil_write(qreg(5, EN_RQ_MSI_DATA), 32'h1111_1111, 4'h7, resp);
    if (resp != EN_RESP_SLVERR) begin
      $error("partial strobe accepted");
      errors++;
    end
    reg_check(qreg(5, EN_RQ_MSI_DATA), 32'h0BAD_F00D);
    axil_write(16'h2010, 32'h1, 4'h1, resp);
    if (resp != EN_RESP_SLVERR) begin
      $error("partial strobe to a policy accepted");
      errors++;
    end
    // unmapped space
    reg_check(16'h0020, 0, '1, EN_RESP_SLVERR);
    reg_check(16'h00FC, 0, '1, EN_RESP_SLVERR);
    reg_check(16'h0800, 0, '1, EN_RESP_SLVERR);
    reg_check(16'h3400, 0, '1, EN_RESP_SLVERR);
    reg_check(16'h4800, 0, '1, EN_RESP_SLVERR);
    reg_check(16'hFFFC, 0, '1, EN_RESP_SLVERR);
    reg_write(16'h5000, 1, EN_RESP_SLVERR);
    reg_write(16'h0024, 1, EN_RESP_SLVERR);
    // forwarded pages
    fork
      begin
        do @(posedge clk); while (!treg_valid);
        if (!treg_write || treg_addr != 16'h2044 || treg_wdata != 32'h55AA) begin
          $error("policy write forwarded as %0d 0x%h 0x%h", treg_write, treg_addr, treg_wdata);
          errors++;
        end
      end
      reg_write(16'h2044, 32'h55AA);
    join
    reg_check(16'h0010, 32'h7000_0010);
    reg_check(16'h0014, 32'h7000_0014);
    reg_check(16'h0018, 32'h7000_0018);
    reg_check(16'h33FC, 32'h7000_33FC);
    reg_write(16'h3FFC, 1, EN_RESP_SLVERR);
    reg_check(16'h4000, 32'h6000_4000);
    reg_check(16'h47F0, 32'h6000_47F0);
    reg_check(16'h47FC, 32'h6000_47FC, '1, EN_RESP_SLVERR);
    reg_write(16'h4040, 7);
    reg_write(16'h47FC, 7, EN_RESP_SLVERR);
    // global control and status
    reg_write(EN_R_CTRL, 1);
    reg_check(EN_R_CTRL, 1);
    reg_write(EN_R_STATUS, 32'h3);
    reg_check(EN_R_STATUS, 32'h2);
    // write and read presented together, the write is applied first
    @(negedge clk);
    s_axil_awaddr  = qreg(9, EN_RQ_MSI_DATA);
    s_axil_wdata   = 32'h7777_0001;
    s_axil_wstrb   = 4'hF;
    s_axil_araddr  = qreg(9, EN_RQ_MSI_DATA);
    s_axil_awvalid = 1;
    s_axil_wvalid  = 1;
    s_axil_arvalid = 1;
    @(posedge clk);
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 0;
    do @(posedge clk); while (!s_axil_rvalid);
    if (s_axil_rdata != 32'h7777_0001) begin
      $error("read beside a write returned 0x%h", s_axil_rdata);
      errors++;
    end
    wait_cycles(10);
  endtask

  // several queues, out-of-order ends, ring wrap and phase
  task automatic case_basic();
    int c;
    setup_queue(0, 2);
    setup_queue(3, 3);
    setup_queue(63, 4);
    reg_write(EN_R_CTRL, 1);
    for (int round = 0; round < 5; round++) begin
      for (int n = 0; n < 3; n++) begin
        c = new_cmd(0, $urandom_range(0, 1), $urandom_range(5, 300));
        cmds[c].tier_status = $urandom_range(2, 4);
        cmds[c].dma_err = ($urandom_range(0, 4) == 0);
        put_cmd(c);
      end
      ring_doorbell(0);
      for (int n = 0; n < 6; n++) begin
        c = new_cmd(3, $urandom_range(0, 1), $urandom_range(5, 300));
        cmds[c].dma_err = ($urandom_range(0, 4) == 0);
        put_cmd(c);
      end
      ring_doorbell(3);
      for (int n = 0; n < 10; n++) begin
        c = new_cmd(63, $urandom_range(0, 1), $urandom_range(5, 600));
        cmds[c].dma_err = ($urandom_range(0, 3) == 0);
        put_cmd(c);
      end
      ring_doorbell(63);
      wait_done();
      reg_write(qreg(0, EN_RQ_CQ_HEAD), q_cq_next[0]);
      reg_write(qreg(3, EN_RQ_CQ_HEAD), q_cq_next[3]);
      reg_write(qreg(63, EN_RQ_CQ_HEAD), q_cq_next[63]);
      reg_check(qreg(0, EN_RQ_SQ_HEAD), q_tail[0]);
      reg_check(qreg(0, EN_RQ_CQ_TAIL), q_cq_next[0]);
      reg_check(qreg(63, EN_RQ_CQ_TAIL), q_cq_next[63]);
      reg_check(qreg(3, EN_RQ_STATUS), 32'h2);
    end
    if (jrel_count != jrel_expected) begin
      $error("%0d jrel pulses for %0d stripe jobs", jrel_count, jrel_expected);
      errors++;
    end
    reg_check(EN_R_STATUS, 32'h2);
  endtask

  // weighted round robin order of fetches
  task automatic case_wrr();
    int qs[5] = '{0, 1, 2, 9, 40};
    int weights[5] = '{3, 1, 0, 2, 4};
    int counts[5] = '{7, 4, 5, 6, 9};
    int pending[64];
    int weight_of[64];
    int expect_order[$];
    int ptr;
    int run;
    int c;
    foreach (qs[i]) begin
      setup_queue(qs[i], 6, weights[i]);
      pending[qs[i]]   = counts[i];
      weight_of[qs[i]] = weights[i] == 0 ? 1 : weights[i];
      for (int n = 0; n < counts[i]; n++) begin
        c = new_cmd(qs[i], EndTier, 2);
        put_cmd(c);
      end
      ring_doorbell(qs[i]);
    end
    // the global enable starts every queue in the same cycle
    reg_write(EN_R_CTRL, 1);
    // reference arbiter
    ptr = 0;
    run = 0;
    forever begin
      int total;
      int next;
      total = 0;
      foreach (pending[q]) total += pending[q];
      if (total == 0) break;
      if (pending[ptr] > 0 && run < weight_of[ptr]) begin
        run++;
      end else begin
        next = -1;
        for (int k = 1; k <= 64; k++) begin
          if (next < 0 && pending[(ptr+k)%64] > 0) next = (ptr + k) % 64;
        end
        ptr = next;
        run = 1;
      end
      pending[ptr]--;
      expect_order.push_back(ptr);
    end
    wait_done();
    if (fetch_order.size() != expect_order.size()) begin
      $error("%0d fetches, expected %0d", fetch_order.size(), expect_order.size());
      errors++;
    end
    foreach (expect_order[i]) begin
      if (i < fetch_order.size() && fetch_order[i] != expect_order[i]) begin
        $error("fetch %0d from queue %0d, expected queue %0d", i, fetch_order[i], expect_order[i]);
        errors++;
      end
    end
  endtask

  // cq full holds the fetch, job table full holds every queue
  task automatic case_full();
    int c;
    setup_queue(1, 2);
    setup_queue(2, 6);
    reg_write(EN_R_CTRL, 1);
    // ring of 4 entries holds 3 completions, software does not consume
    for (int n = 0; n < 3; n++) begin
      c = new_cmd(1, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(1);
    wait_done();
    for (int n = 0; n < 2; n++) begin
      c = new_cmd(1, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(1);
    wait_cycles(300);
    reg_check(qreg(1, EN_RQ_SQ_HEAD), 3);
    reg_check(qreg(1, EN_RQ_CQ_TAIL), 3);
    if (q_fetches[1] != 3) begin
      $error("queue 1 fetched %0d entries with a full cq", q_fetches[1]);
      errors++;
    end
    // one entry consumed lets one command through
    reg_write(qreg(1, EN_RQ_CQ_HEAD), 1);
    wait_cycles(300);
    reg_check(qreg(1, EN_RQ_SQ_HEAD), 0);
    reg_check(qreg(1, EN_RQ_CQ_TAIL), 0);
    reg_write(qreg(1, EN_RQ_CQ_HEAD), 0);
    wait_done();
    reg_check(qreg(1, EN_RQ_SQ_HEAD), 1);
    // job table full
    hold_ends = 1;
    for (int n = 0; n < 20; n++) begin
      c = new_cmd(2, n % 2 == 0 ? EndTier : EndStripe, 10);
      put_cmd(c);
    end
    ring_doorbell(2);
    wait_cycles(600);
    reg_check(EN_R_JOBS, 16);
    reg_check(qreg(2, EN_RQ_SQ_HEAD), 16);
    reg_check(qreg(2, EN_RQ_STATUS), 32'h0000_1000, 32'h0000_1F00);
    reg_check(EN_R_STATUS, 32'h0, 32'h2);
    hold_ends = 0;
    wait_done();
    reg_check(qreg(2, EN_RQ_SQ_HEAD), 20);
    reg_check(EN_R_STATUS, 32'h2);
  endtask

  // drain and disable
  task automatic case_drain();
    int c;
    bit [31:0] data;
    setup_queue(4, 6);
    setup_queue(7, 6);
    reg_write(EN_R_CTRL, 1);
    hold_ends = 1;
    for (int n = 0; n < 12; n++) begin
      c = new_cmd(4, n % 4 == 1 ? EndRead : (n % 3 == 0 ? EndTier : EndStripe), 50);
      if (n % 4 == 1) cmds[c].opcode = n == 5 ? EN_OP_SCRUB : EN_OP_GET;
      put_cmd(c);
    end
    ring_doorbell(4);
    for (int n = 0; n < 4; n++) begin
      c = new_cmd(7, n == 2 ? EndRead : EndStripe, 50);
      if (n == 2) cmds[c].opcode = EN_OP_MIGRATE;
      put_cmd(c);
    end
    ring_doorbell(7);
    wait_cycles(300);
    reg_write(qreg(4, EN_RQ_CTRL), 32'h0000_0103);
    reg_write(qreg(7, EN_RQ_CTRL), 32'h0000_0100);
    wait_cycles(20);
    reg_read(qreg(4, EN_RQ_SQ_HEAD), data);
    begin
      int head4;
      int fetched4;
      head4 = data;
      fetched4 = q_fetches[4];
      for (int n = 0; n < 8; n++) begin
        c = new_cmd(4, EndTier, 5);
        put_cmd(c);
      end
      ring_doorbell(4);
      reg_check(qreg(4, EN_RQ_STATUS), 32'h0, 32'h4);
      hold_ends = 0;
      wait_cycles(2000);
      reg_check(qreg(4, EN_RQ_SQ_HEAD), head4);
      if (q_fetches[4] != fetched4) begin
        $error("drained queue fetched");
        errors++;
      end
      reg_check(qreg(4, EN_RQ_STATUS), 32'h4, 32'h1F04);
      reg_check(qreg(7, EN_RQ_STATUS), 32'h6, 32'h1F06);
      if (exp_cpl[4].size() != 8 || exp_cpl[7].size() != 0) begin
        $error("drain: %0d and %0d completions missing", exp_cpl[4].size(), exp_cpl[7].size());
        errors++;
      end
      // clearing drain lets the rest through
      reg_write(qreg(4, EN_RQ_CTRL), 32'h0000_0101);
      wait_done();
    end
  endtask

  // coalescing by count and by time, and an msi error
  task automatic case_msi();
    int c;
    setup_queue(6, 6, 1, 3 | (2000 << 8));
    setup_queue(8, 6, 1, 200 | (300 << 8));
    setup_queue(10, 6, 1, 0);
    reg_write(EN_R_CTRL, 1);
    for (int n = 0; n < 9; n++) begin
      c = new_cmd(6, EndTier, $urandom_range(5, 60));
      put_cmd(c);
    end
    ring_doorbell(6);
    for (int n = 0; n < 2; n++) begin
      c = new_cmd(8, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(8);
    for (int n = 0; n < 4; n++) begin
      c = new_cmd(10, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(10);
    wait_done();
    wait_cycles(2500);
    // an msi covers every entry written before it, so a late one covers more than the count
    if (q_msis[6] < 2 || q_msis[6] > 3 || q_msis[8] != 1 || q_msis[10] != 0 ||
        q_since_msi[6] != 0 || q_since_msi[8] != 0) begin
      $error("msi counts %0d %0d %0d with %0d and %0d entries uncovered", q_msis[6], q_msis[8],
             q_msis[10], q_since_msi[6], q_since_msi[8]);
      errors++;
    end
    // a failing msi sets MSI_ERROR and the completions go on
    wr_err_addr.push_back(msi_addr(6));
    for (int n = 0; n < 6; n++) begin
      c = new_cmd(6, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(6);
    wait_done();
    wait_cycles(100);
    reg_check(EN_R_STATUS, 32'h3);
    reg_check(qreg(6, EN_RQ_STATUS), 32'h2, 32'h1);
    reg_write(EN_R_STATUS, 1);
    reg_check(EN_R_STATUS, 32'h2);
  endtask

  // ring access errors
  task automatic case_ring_error();
    int c;
    bit [31:0] data;
    setup_queue(12, 6);
    setup_queue(13, 6);
    setup_queue(14, 6);
    reg_write(EN_R_CTRL, 1);
    q_tolerant[12] = 1;
    q_tolerant[14] = 1;
    // cq write error on entry 3 of queue 12 while queue 13 runs
    wr_err_addr.push_back(cq_base(12) + 32 * 3);
    for (int n = 0; n < 10; n++) begin
      c = new_cmd(12, n % 2 ? EndStripe : EndTier, 30 + 40 * n);
      put_cmd(c);
    end
    ring_doorbell(12);
    for (int n = 0; n < 12; n++) begin
      c = new_cmd(13, n % 2 ? EndStripe : EndTier, $urandom_range(5, 400));
      cmds[c].dma_err = n == 5;
      put_cmd(c);
    end
    ring_doorbell(13);
    wait_done();
    wait_cycles(200);
    reg_check(qreg(12, EN_RQ_STATUS), 32'h0003_0001, 32'hFFFF_1F01);
    if (q_cq_writes[12] < 4) begin
      $error("queue 12 wrote %0d cq entries", q_cq_writes[12]);
      errors++;
    end
    reg_check(EN_R_JOBS, 0);
    // no fetch after the error
    for (int n = 0; n < 3; n++) begin
      c = new_cmd(12, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(12);
    begin
      int fetched = q_fetches[12];
      wait_cycles(300);
      if (q_fetches[12] != fetched) begin
        $error("queue 12 fetched with RING_ERROR set");
        errors++;
      end
    end
    // sq fetch error on entry 4 of queue 14
    rd_err_addr.push_back(sq_base(14) + 64 * 4);
    for (int n = 0; n < 10; n++) begin
      c = new_cmd(14, n % 2 ? EndStripe : EndTier, 100 + 20 * n);
      put_cmd(c);
    end
    ring_doorbell(14);
    for (int n = 0; n < 6; n++) begin
      c = new_cmd(13, EndTier, $urandom_range(5, 100));
      put_cmd(c);
    end
    ring_doorbell(13);
    wait_done();
    wait_cycles(300);
    reg_read(qreg(14, EN_RQ_STATUS), data);
    if (data[0] != 1 || data[31:16] != q_cq_writes[14] || data[31:16] > 4 || data[12:8] != 0) begin
      $error("queue 14 status 0x%h after %0d cq writes", data, q_cq_writes[14]);
      errors++;
    end
    reg_check(EN_R_JOBS, 0);
    reg_check(qreg(13, EN_RQ_STATUS), 32'h2);
    // clear and restart queue 14 from a fresh ring
    reg_write(qreg(14, EN_RQ_CTRL), 0);
    reg_write(qreg(14, EN_RQ_STATUS), 1);
    reg_check(qreg(14, EN_RQ_STATUS), 32'h0, 32'h1);
    rd_err_addr.delete();
    exp_cpl[14].delete();
    q_tolerant[14] = 0;
    setup_queue(14, 5);
    for (int n = 0; n < 5; n++) begin
      c = new_cmd(14, EndStripe, 20);
      put_cmd(c);
    end
    ring_doorbell(14);
    wait_done();
    exp_cpl[12].delete();
  endtask

  // malformed entries complete INVALID without an admission
  task automatic case_invalid();
    int c;
    int adm_before;
    setup_queue(20, 5);
    reg_write(EN_R_CTRL, 1);
    adm_before = adm_count;
    for (int n = 0; n < 14; n++) begin
      c = new_cmd(20, EndTier, 5);
      cmds[c].invalid = 1;
      case (n)
        0:  cmds[c].opcode = 8'h00;
        1:  cmds[c].opcode = 8'h05;
        2:  cmds[c].opcode = 8'hFF;
        3: begin
          cmds[c].opcode = EN_OP_GET;
          cmds[c].sglcnt = 32'd0;
        end
        4: begin
          cmds[c].opcode = EN_OP_MIGRATE;
          cmds[c].aux = 64'h50_0000_0020;
        end
        5: begin
          cmds[c].opcode = EN_OP_SCRUB;
          cmds[c].aux = 64'h50_0000_0008;
        end
        6:  cmds[c].len = 64'd0;
        7:  cmds[c].len = 64'h1_0000_0000;
        8:  cmds[c].len = 64'h8000_0000_0000_0001;
        9:  cmds[c].sglcnt = 32'd0;
        10: cmds[c].sglcnt = 32'h1_0000;
        11: cmds[c].rec = 64'h40_0000_0020;
        12: cmds[c].rec = 64'h40_0000_0001;
        default: begin
          cmds[c].invalid = 0;
          cmds[c].len = 64'hFFFF_FFFF;
          cmds[c].sglcnt = 32'hFFFF;
        end
      endcase
      put_cmd(c);
    end
    ring_doorbell(20);
    wait_done();
    if (adm_count != adm_before + 1) begin
      $error("%0d admissions for one well-formed entry", adm_count - adm_before);
      errors++;
    end
  endtask

  // get, migrate and scrub beside puts, with their own checks and completions
  task automatic case_read();
    int c;
    int adm_before;
    int gadm_before;
    int puts;
    int reads;
    setup_queue(5, 4);
    setup_queue(17, 3);
    reg_write(EN_R_CTRL, 1);
    adm_before = adm_count;
    gadm_before = gadm_count;
    puts = 0;
    reads = 0;
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 12; n++) begin
        automatic int q = (n % 3 == 0) ? 17 : 5;
        automatic int kind = $urandom_range(0, 9);
        if (kind < 3) begin
          c = new_cmd(q, $urandom_range(0, 1), $urandom_range(5, 300));
          cmds[c].dma_err = ($urandom_range(0, 4) == 0);
          puts++;
        end else begin
          c = new_cmd(q, EndRead, $urandom_range(5, 300));
          cmds[c].opcode = kind < 6 ? EN_OP_GET : (kind < 8 ? EN_OP_MIGRATE : EN_OP_SCRUB);
          cmds[c].erase = $urandom();
          cmds[c].len = $urandom_range(0, 1) ? 64'd0 : 64'hFFFF_FFFF_0000_0000;
          cmds[c].read_status = $urandom_range(0, 3) == 0 ? EN_ST_DATA_CORRUPT :
              ($urandom_range(0, 3) == 0 ? EN_ST_DMA_ERROR : EN_ST_OK);
          cmds[c].read_rel = cmds[c].opcode == EN_OP_MIGRATE && $urandom_range(0, 1);
          if (cmds[c].opcode == EN_OP_SCRUB) cmds[c].aux = 64'h50_0000_0010 + 64'h40 * c;
          if (cmds[c].opcode != EN_OP_GET) cmds[c].sglcnt = $urandom_range(0, 1) ? 32'd0 : 32'hFFFF_FFFF;
          reads++;
          case ($urandom_range(0, 7))
            0: begin
              cmds[c].invalid = 1;
              cmds[c].rec = cmds[c].rec + 64'h20;
            end
            1: begin
              if (cmds[c].opcode == EN_OP_GET) cmds[c].sglcnt = $urandom_range(0, 1) ? 32'd0 : 32'h1_0000;
              else if (cmds[c].opcode == EN_OP_MIGRATE) cmds[c].aux = cmds[c].aux + 64'h10;
              else cmds[c].aux = cmds[c].aux + 64'h4;
              cmds[c].invalid = 1;
            end
            default: ;
          endcase
          if (cmds[c].invalid) reads--;
        end
        put_cmd(c);
      end
      ring_doorbell(5);
      ring_doorbell(17);
      wait_done();
      reg_write(qreg(5, EN_RQ_CQ_HEAD), q_cq_next[5]);
      reg_write(qreg(17, EN_RQ_CQ_HEAD), q_cq_next[17]);
    end
    if (adm_count != adm_before + puts || gadm_count != gadm_before + reads) begin
      $error("%0d put and %0d read admissions for %0d and %0d entries", adm_count - adm_before,
             gadm_count - gadm_before, puts, reads);
      errors++;
    end
    if (jrel_count != jrel_expected) begin
      $error("%0d jrel pulses for %0d expected", jrel_count, jrel_expected);
      errors++;
    end
    reg_check(EN_R_STATUS, 32'h2);
  endtask

  // cycles in which an msi waits for the context memory behind a fetch
  int msi_load_waits = 0;
  always @(posedge clk) begin
    if (rst_n && dut.u_cpl.wr_state == dut.u_cpl.WR_MSI_LOAD && !dut.u_cpl.ctx_rd_grant)
      msi_load_waits++;
  end

  // msis on every entry of two queues while two others keep the fetch busy
  // covers: REQ-HOST-010 REQ-HOST-014
  task automatic case_msi_busy();
    int c;
    int msi_queues[2] = '{30, 33};
    int busy_queues[2] = '{44, 45};
    setup_queue(30, 6, 1, 1);
    setup_queue(33, 6, 1, 1 | (4 << 8));
    setup_queue(44, 7, 2);
    setup_queue(45, 7, 3);
    reg_write(EN_R_CTRL, 1);
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 20; n++) begin
        foreach (msi_queues[i]) begin
          c = new_cmd(msi_queues[i], EndTier, $urandom_range(2, 40));
          put_cmd(c);
        end
      end
      for (int n = 0; n < 30; n++) begin
        foreach (busy_queues[i]) begin
          c = new_cmd(busy_queues[i], $urandom_range(0, 1), $urandom_range(2, 60));
          put_cmd(c);
        end
      end
      foreach (msi_queues[i]) ring_doorbell(msi_queues[i]);
      foreach (busy_queues[i]) ring_doorbell(busy_queues[i]);
      wait_done();
      foreach (msi_queues[i]) begin
        reg_write(qreg(msi_queues[i], EN_RQ_CQ_HEAD), q_cq_next[msi_queues[i]]);
      end
      foreach (busy_queues[i]) begin
        reg_write(qreg(busy_queues[i], EN_RQ_CQ_HEAD), q_cq_next[busy_queues[i]]);
      end
    end
    wait_cycles(200);
    foreach (msi_queues[i]) begin
      automatic int q = msi_queues[i];
      if (q_msis[q] == 0 || q_since_msi[q] != 0) begin
        $error("queue %0d: %0d msis, %0d entries uncovered", q, q_msis[q], q_since_msi[q]);
        errors++;
      end
    end
    foreach (busy_queues[i]) begin
      if (q_msis[busy_queues[i]] != 0) begin
        $error("queue %0d sent an msi with COAL.count 0", busy_queues[i]);
        errors++;
      end
    end
    if (msi_load_waits == 0) begin
      $error("no msi met a fetch at the context memory");
      errors++;
    end
    $display("msi_busy: %0d and %0d msis, %0d cycles of msi loads waiting", q_msis[30], q_msis[33],
             msi_load_waits);
  endtask

  // reads back to back with a random rready, each answered once and in order
  task automatic case_reads();
    bit [15:0] addrs[$];
    bit [31:0] wants[$];
    int issued;
    int taken;
    for (int q = 0; q < 16; q++) reg_write(qreg(q, EN_RQ_MSI_DATA), 32'h5EED_0000 + 32'h111 * q);
    for (int n = 0; n < 200; n++) begin
      int pick;
      pick = $urandom_range(0, 19);
      if (pick < 16) begin
        addrs.push_back(qreg(pick, EN_RQ_MSI_DATA));
        wants.push_back(32'h5EED_0000 + 32'h111 * pick);
      end else if (pick < 18) begin
        addrs.push_back(EN_R_VERSION);
        wants.push_back(EN_VERSION);
      end else begin
        addrs.push_back(16'h0014);
        wants.push_back(32'h7000_0014);
      end
    end
    issued = 0;
    taken  = 0;
    fork
      begin
        foreach (addrs[n]) begin
          @(negedge clk);
          s_axil_araddr  = addrs[n];
          s_axil_arvalid = 1'b1;
          do @(posedge clk); while (!s_axil_arready);
          issued++;
          if ($urandom_range(0, 1)) begin
            @(negedge clk);
            s_axil_arvalid = 1'b0;
            repeat ($urandom_range(0, 5)) @(negedge clk);
          end
        end
        @(negedge clk);
        s_axil_arvalid = 1'b0;
      end
      begin
        while (taken < addrs.size()) begin
          @(negedge clk);
          s_axil_rready = $urandom_range(0, 2) == 0 ? 1'b0 : 1'b1;
          if ($urandom_range(0, 15) == 0) begin
            s_axil_rready = 1'b0;
            repeat ($urandom_range(5, 30)) @(negedge clk);
            s_axil_rready = 1'b1;
          end
          @(posedge clk);
          if (s_axil_rvalid && s_axil_rready) begin
            if (s_axil_rresp != EN_RESP_OKAY || s_axil_rdata != wants[taken]) begin
              $error("read %0d of 0x%04h returned 0x%h resp %0d, expected 0x%h", taken,
                     addrs[taken], s_axil_rdata, s_axil_rresp, wants[taken]);
              errors++;
            end
            taken++;
          end
        end
      end
    join
    @(negedge clk);
    s_axil_rready = 1'b1;
    wait_cycles(50);
    if (s_axil_rvalid || issued != addrs.size()) begin
      $error("%0d reads issued, %0d answered, a response left over", issued, taken);
      errors++;
    end
  endtask

  // a read-path command set up on queue q, well formed, ending through gcpl
  function automatic int new_get(int q, int delay);
    int c;
    c = new_cmd(q, EndRead, delay);
    cmds[c].opcode = EN_OP_GET;
    cmds[c].len = 64'd0;
    cmds[c].erase = 20'h3;
    return c;
  endfunction

  task automatic wait_admitted(int c, int limit, string what);
    longint start;
    start = cycle;
    while (adm_at[c] < 0 && cycle - start < limit) @(posedge clk);
    if (adm_at[c] < 0) begin
      $error("%s not admitted %0d cycles after its doorbell", what, limit);
      errors++;
    end else begin
      $display("%s admitted %0d cycles after its doorbell", what, adm_at[c] - start);
    end
  endtask

  // entries held on one stream leave the other stream's fetch and admission alone
  // covers: REQ-HOST-023
  task automatic case_streams();
    int c;
    setup_queue(0, 4);
    setup_queue(1, 4);
    setup_queue(2, 4);
    setup_queue(3, 4);
    reg_write(EN_R_CTRL, 1);

    // six GETs wait for en_get, then a PUT on another queue
    gadm_ready_pct = 0;
    for (int n = 0; n < 6; n++) begin
      c = new_get(0, 20);
      put_cmd(c);
    end
    ring_doorbell(0);
    wait_cycles(300);
    if (q_landed[0] != 6) begin
      $error("%0d of six held GET entries read", q_landed[0]);
      errors++;
    end
    c = new_cmd(1, EndTier, 5);
    put_cmd(c);
    ring_doorbell(1);
    wait_admitted(c, 200, "PUT behind six held GETs");
    gadm_ready_pct = 70;
    wait_done();

    // six PUTs wait for en_tier, then a GET on another queue
    adm_ready_pct = 0;
    for (int n = 0; n < 6; n++) begin
      c = new_cmd(2, EndStripe, 20);
      put_cmd(c);
    end
    ring_doorbell(2);
    wait_cycles(300);
    if (q_landed[2] != 6) begin
      $error("%0d of six held PUT entries read", q_landed[2]);
      errors++;
    end
    c = new_get(3, 5);
    put_cmd(c);
    ring_doorbell(3);
    wait_admitted(c, 200, "GET behind six held PUTs");
    adm_ready_pct = 80;
    wait_done();
  endtask

  // an sq fetch error while both admission queues hold entries stops its queue at once
  // covers: REQ-HOST-024
  task automatic case_fetch_error();
    int c;
    bit [31:0] data;
    longint start;
    setup_queue(8, 4);
    setup_queue(9, 4);
    setup_queue(10, 4);
    reg_write(EN_R_CTRL, 1);
    adm_ready_pct  = 0;
    gadm_ready_pct = 0;
    for (int n = 0; n < 5; n++) begin
      c = new_cmd(8, EndTier, 5);
      put_cmd(c);
      c = new_get(9, 5);
      put_cmd(c);
    end
    ring_doorbell(8);
    ring_doorbell(9);
    wait_cycles(300);

    // entry 2 of queue 10 fails, with fetches of the queue before and after it
    q_tolerant[10] = 1;
    rd_err_addr.push_back(sq_base(10) + 64 * 2);
    q_err_beat[10] = -1;
    for (int n = 0; n < 8; n++) begin
      c = new_cmd(10, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(10);
    start = cycle;
    while (q_rerr_at[10] < 0 && cycle - start < 2000) @(posedge clk);
    if (q_err_beat[10] < 0 || q_rerr_at[10] < 0) begin
      $error("fetch error of queue 10: beat at %0d, RING_ERROR at %0d", q_err_beat[10],
             q_rerr_at[10]);
      errors++;
    end else if (q_rerr_at[10] - q_err_beat[10] != RingErrorCycles) begin
      $error("RING_ERROR of queue 10 set %0d cycles after the error beat, expected %0d",
             q_rerr_at[10] - q_err_beat[10], RingErrorCycles);
      errors++;
    end else begin
      $display("RING_ERROR of queue 10 set %0d cycles after the error beat",
               q_rerr_at[10] - q_err_beat[10]);
    end
    if (!adm_valid || !gadm_valid) begin
      $error("admission queues not both held at the fetch error");
      errors++;
    end
    begin
      int fetched = q_fetches[10];
      wait_cycles(200);
      if (q_fetches[10] != fetched) begin
        $error("queue 10 fetched after RING_ERROR was set");
        errors++;
      end
      if (fetched >= 8) begin
        $error("queue 10 fetched all of its entries past the error");
        errors++;
      end
    end

    adm_ready_pct  = 80;
    gadm_ready_pct = 70;
    wait_done();
    reg_read(qreg(10, EN_RQ_STATUS), data);
    if (data[0] != 1 || data[31:16] != q_cq_writes[10] || data[12:8] != 0) begin
      $error("queue 10 status 0x%h after %0d cq writes", data, q_cq_writes[10]);
      errors++;
    end
    reg_check(qreg(8, EN_RQ_STATUS), 32'h2);
    reg_check(qreg(9, EN_RQ_STATUS), 32'h2);
    exp_cpl[10].delete();
  endtask

  // software refills what SQ_HEAD has passed while fetches are outstanding
  // covers: REQ-HOST-025 REQ-HOST-026 REQ-IF-033
  task automatic case_sq_head();
    int c;
    int size;
    int total;
    bit [31:0] head;
    longint start;
    size = 4;
    setup_queue(1, 2);
    reg_write(EN_R_CTRL, 1);
    rd_lat_min = 200;
    rd_lat_max = 500;

    // three entries fetched, one read back
    rd_hold = 1;
    for (int n = 0; n < 3; n++) begin
      c = new_cmd(1, EndTier, 5);
      put_cmd(c);
    end
    ring_doorbell(1);
    start = cycle;
    while (q_fetches[1] < 3 && cycle - start < 500) @(posedge clk);
    rd_release = 1;
    while (q_landed[1] < 1 && cycle - start < 2000) @(posedge clk);
    wait_cycles(5);
    reg_check(qreg(1, EN_RQ_SQ_HEAD), 1);
    reg_check(qreg(1, EN_RQ_STATUS), 32'h0000_0300, 32'h0000_1F02);

    // software writes new commands only into entries that SQ_HEAD has passed
    total = 3;
    while (total < 60) begin
      reg_read(qreg(1, EN_RQ_SQ_HEAD), head);
      if (rd_hold && head != q_landed[1] % size) begin
        $error("SQ_HEAD reads %0d with %0d entries read", head, q_landed[1]);
        errors++;
      end
      for (int n = (head - q_tail[1] - 1 + 2 * size) % size; n > 0 && total < 60; n--) begin
        c = new_cmd(1, EndTier, $urandom_range(2, 30));
        put_cmd(c);
        total++;
      end
      ring_doorbell(1);
      reg_write(qreg(1, EN_RQ_CQ_HEAD), q_cq_next[1]);
      rd_hold = $urandom_range(0, 1);
      rd_release = 0;
      wait_cycles($urandom_range(10, 400));
      if (rd_hold) wait_cycles(3);
    end
    rd_hold = 0;
    wait_done();
    reg_write(qreg(1, EN_RQ_CQ_HEAD), q_cq_next[1]);

    // a new ring is refused while a fetch of the queue is in flight
    rd_hold = 1;
    c = new_cmd(1, EndTier, 5);
    put_cmd(c);
    ring_doorbell(1);
    start = cycle;
    while (q_fetches[1] < total + 1 && cycle - start < 500) @(posedge clk);
    reg_write(qreg(1, EN_RQ_CTRL), 0);
    wait_cycles(600);
    reg_check(qreg(1, EN_RQ_STATUS), 32'h0000_0100, 32'h0000_1F07);
    reg_write(qreg(1, EN_RQ_SIZE), 3, EN_RESP_SLVERR);
    reg_write(qreg(1, EN_RQ_SQ_LO), 0, EN_RESP_SLVERR);
    reg_check(qreg(1, EN_RQ_SIZE), 2);
    rd_hold = 0;
    wait_done();
    reg_check(qreg(1, EN_RQ_STATUS), 32'h6, 32'h1F07);
    reg_check(qreg(1, EN_RQ_SQ_HEAD), q_tail[1]);
    reg_write(qreg(1, EN_RQ_SIZE), 3);
    reg_check(qreg(1, EN_RQ_SQ_HEAD), 0);
    rd_lat_min = 3;
    rd_lat_max = 40;
  endtask

  // a cq write error while its queue goes on being fetched, its done placed one to eight cycles
  // after a commit of the queue
  // covers: REQ-HOST-016 REQ-HOST-027
  task automatic case_cq_error();
    int c;
    int q;
    int boundary;
    int fetched;
    longint start;
    bit [31:0] data;
    boundary = 0;
    rd_ready_pct = 100;
    reg_write(EN_R_CTRL, 1);
    for (int run = 0; run < 16; run++) begin
      q = 20 + run;
      setup_queue(q, 6);
      q_tolerant[q] = 1;
      wr_err_addr.push_back(cq_base(q) + 32 * 2);
      for (int n = 0; n < 40; n++) begin
        c = new_cmd(q, EndTier, $urandom_range(2, 6));
        put_cmd(c);
      end
      wr_err_offset = 1 + run % 8;
      ring_doorbell(q);
      start = cycle;
      while (q_rerr_at[q] < 0 && cycle - start < 3000) @(posedge clk);
      if (q_cqerr_done[q] < 0 || q_rerr_at[q] < 0) begin
        $error("cq write error of queue %0d: done at %0d, RING_ERROR at %0d", q, q_cqerr_done[q],
               q_rerr_at[q]);
        errors++;
      end else if (q_rerr_at[q] - q_cqerr_done[q] != CqErrorCycles) begin
        $error("RING_ERROR of queue %0d set %0d cycles after the failing done, expected %0d", q,
               q_rerr_at[q] - q_cqerr_done[q], CqErrorCycles);
        errors++;
      end
      wr_err_offset = -1;
      fetched = q_fetches[q];
      wait_cycles(100);
      $display("queue %0d: done placed %0d and last commit %0d cycles before it, %0d fetched", q,
               1 + run % 8, q_cqerr_done[q] - q_commit_at[q], fetched);
      if (q_commit_at[q] == q_cqerr_done[q]) boundary++;
      if (q_fetches[q] != fetched || fetched >= 40) begin
        $error("queue %0d fetched %0d entries of 40, %0d of them after RING_ERROR was set", q,
               q_fetches[q], q_fetches[q] - fetched);
        errors++;
      end

      // the lost jobs end and free their slots
      wait_done();
      reg_read(qreg(q, EN_RQ_STATUS), data);
      if (data[0] != 1 || data[31:16] != 2 || data[12:8] != 0) begin
        $error("queue %0d status 0x%h after a cq write error on entry 2", q, data);
        errors++;
      end
      exp_cpl[q].delete();
    end
    if (boundary == 0) begin
      $error("no failing done arrived in the cycle of a commit of its queue");
      errors++;
    end
    rd_ready_pct = 70;
  endtask

  string name;

  initial begin
    errors = 0;
    ncmds = 0;
    hold_ends = 0;
    for (int q = 0; q < 64; q++) begin
      q_tolerant[q] = 0;
      q_cq_writes[q] = 0;
      q_cq_done[q] = 0;
      q_fetches[q] = 0;
      q_msis[q] = 0;
      q_since_msi[q] = 0;
      q_coal_count[q] = 0;
      q_coal_time[q] = 0;
      q_size[q] = 1;
      q_landed[q] = 0;
      q_err_beat[q] = -1;
      q_cqerr_done[q] = -1;
      q_commit_at[q] = -1000;
    end
    for (int c = 0; c < MaxCmds; c++) adm_at[c] = -1;
    hfc_busy = 4'b0000;
    hfd_busy = 3'b000;
    if (!$value$plusargs("case=%s", name)) name = "regs";
    do_reset(1);
    case (name)
      "regs": case_regs();
      "basic": case_basic();
      "wrr": case_wrr();
      "full": case_full();
      "drain": case_drain();
      "msi": case_msi();
      "ring_error": case_ring_error();
      "invalid": case_invalid();
      "read": case_read();
      "reads": case_reads();
      "msi_busy": case_msi_busy();
      "streams": case_streams();
      "fetch_error": case_fetch_error();
      "sq_head": case_sq_head();
      "cq_error": case_cq_error();
      default: $fatal(1, "unknown case %s", name);
    endcase
    for (int q = 0; q < 64; q++) begin
      if (!q_tolerant[q] && exp_cpl[q].size() != 0) begin
        $error("queue %0d: %0d completions never written", q, exp_cpl[q].size());
        errors++;
      end
    end
    begin
      int writes;
      int fetches;
      writes  = 0;
      fetches = 0;
      for (int q = 0; q < 64; q++) begin
        writes += q_cq_writes[q];
        fetches += q_fetches[q];
      end
      $display(
          "%s: %0d commands, %0d fetches, %0d admissions, %0d cq entries, %0d jrel, %0d cycles",
          name, ncmds, fetches, adm_count, writes, jrel_count, cycle);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

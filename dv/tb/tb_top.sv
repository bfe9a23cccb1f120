// testbench code: state changes in place inside the clock edge, the collector samples rst_n
// synchronously, and register offsets use only their low bits
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off SYNCASYNCNET
module tb_top;

  localparam int QUEUES = 64;
  localparam int MAX_REPORT = 20;
  localparam longint READS_WAIT = 50000;
  localparam longint MSI_WAIT = 200000;
  localparam logic [31:0] VERSION = 32'h0001_0002;
  localparam int PHASE_A_ID = 9;
  // AXI ID of en_host's read and write clients
  localparam int HOST_ID = 0;

  // reset and clock
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  // the clock starts once reset has fallen, so the random start state never sees an edge
  initial begin
    #1 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

`ifdef VERILATOR
  // two-state start: a synchronizer that starts low gives the flops behind it no reset edge, so
  // its output is held high until the input has fallen
  initial begin
    force u_dut.rst_sync_n = 1'b1;
    #2 release u_dut.rst_sync_n;
  end
`endif

  always @(posedge clk) cycle <= cycle + 1;

  // register port
  logic [ 15:0] s_axil_awaddr = '0;
  logic [  2:0] s_axil_awprot = '0;
  logic         s_axil_awvalid = 1'b0;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready = 1'b0;
  logic [ 15:0] s_axil_araddr = '0;
  logic [  2:0] s_axil_arprot = '0;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready = 1'b0;

  // memory port
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  en_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  // knobs, one plusarg each
  string  case_dir;
  longint budget;
  int     ready_pct;
  int     reset_after;
  bit     first_cycle;
  int     slow_source;
  real    perf_target;
  int     peak_min;
  bit     read_check;
  bit     perf_windows;
  int     failures = 0;

  function automatic longint knob(string name);
    longint value;
    if (!$value$plusargs({name, "=%d"}, value)) $fatal(1, "no +%s= knob", name);
    return value;
  endfunction

  function automatic void read_knobs();
    string text;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=DIR");
    budget = knob("budget");
    ready_pct = int'(knob("ready_pct"));
    reset_after = int'(knob("reset_after_cq"));
    first_cycle = knob("first_cycle") != 0;
    slow_source = int'(knob("slow_source"));
    peak_min = int'(knob("peak_min"));
    read_check = knob("read_check") != 0;
    perf_windows = knob("perf_windows") != 0;
    if (read_check && reset_after > 0)
      $fatal(1, "+read_check=1 counts from time 0, so it cannot follow a reset in mid-run");
    if (!$value$plusargs("perf_target=%s", text)) $fatal(1, "no +perf_target= knob");
    perf_target = text.atoreal();
    u_mem.ready_pct = ready_pct;
    u_mem.jitter = int'(knob("jitter"));
    u_mem.latency = int'(knob("latency"));
  endfunction

  function automatic void fail(string text);
    failures++;
    if (failures <= MAX_REPORT) $error("%s", text);
  endfunction

`ifndef TB_NETLIST
  // Ring error latency. A beat of read client 0 reaches rd_dat of en_host eight cycles after its
  // R beat, plus one cycle for every cycle in which it has landed in the read buffer of en_dma and
  // is not read, and each such cycle needs a cause: a beat read ahead of it, its bank being
  // written or no credit. Every B response of ID 0 reaches wr_done two cycles later. RING_ERROR
  // follows a failing beat at rd_dat by four cycles and a failing CQ write at wr_done by three.
  localparam int RingLog = 4096;

  typedef struct {
    longint at;
    bit     err;
  } arrival_t;

  typedef struct {
    longint due;
    longint origin;
    int     queue;
    bit     was_set;
    bit     write;
  } ring_check_t;

  arrival_t    host_r[$];
  arrival_t    host_b[$];
  ring_check_t ring_checks[$];
  bit    [3:0] drain_log[RingLog];
  logic [63:0] rerr_prev;
  longint      host_beats = 0;
  int          host_wait_max = 0;
  longint      host_writes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_r.delete();
      host_b.delete();
      ring_checks.delete();
      rerr_prev = '0;
    end else begin
      // read buffer, per cycle while an SQ beat is on its way: client 0 read, another client
      // read, client 0 bank written, no client 0 credit
      if (host_r.size() != 0)
        drain_log[cycle%RingLog] = {
          !u_dut.u_dma.u_rd_buf.g_client[0].credit_ok,
          u_dut.u_dma.u_rd_buf.g_client[0].bank_busy,
          u_dut.u_dma.u_rd_buf.drain && !u_dut.u_dma.u_rd_buf.drain_grant[0],
          u_dut.u_dma.u_rd_buf.drain_grant[0]
        };

      if (m_axi_rvalid && m_axi_rready && m_axi_rid == HOST_ID)
        host_r.push_back('{cycle, m_axi_rresp[1]});
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == HOST_ID)
        host_b.push_back('{cycle, m_axi_bresp[1]});

      if (u_dut.u_host.rd_dat_valid) begin
        arrival_t r;
        longint drained;
        int ahead;
        int others;
        int bank;
        int credit;
        r = host_r.pop_front();
        drained = cycle - 5;
        ahead = 0;
        others = 0;
        bank = 0;
        credit = 0;
        if (drained < r.at + 3 || drained - r.at > RingLog || !drain_log[drained%RingLog][0]) begin
          fail($sformatf("host beat of R at %0d reaches rd_dat at %0d", r.at, cycle));
        end else begin
          for (longint x = r.at + 3; x < drained; x++) begin
            if (drain_log[x%RingLog][0]) ahead++;
            else if (drain_log[x%RingLog][1]) others++;
            else if (drain_log[x%RingLog][2]) bank++;
            else if (drain_log[x%RingLog][3]) credit++;
            else fail($sformatf("host beat of R at %0d not read at %0d for no cause", r.at, x));
          end
        end
        host_beats++;
        if (cycle - r.at - 8 > host_wait_max) host_wait_max = int'(cycle - r.at - 8);
        if (r.err != u_dut.u_host.rd_dat_err)
          fail($sformatf("host beat of R at %0d with error %0b reaches rd_dat with error %0b",
                         r.at, r.err, u_dut.u_host.rd_dat_err));
        if (r.err) begin
          int q;
          q = int'(u_dut.u_host.u_fetch.order_out_data[9:4]);
          $display("ring error: SQ entry of queue %0d fails on R at cycle %0d, rd_dat at %0d", q,
                   r.at, cycle);
          $display("ring error: read buffer wait %0d client 0, %0d other, %0d bank, %0d credit",
                   ahead, others, bank, credit);
          ring_checks.push_back('{cycle + 4, r.at, q, rerr_prev[q], 1'b0});
        end
      end

      if (u_dut.u_host.wr_done_valid) begin
        arrival_t b;
        b = host_b.pop_front();
        host_writes++;
        if (cycle - b.at != 2 || b.err != u_dut.u_host.wr_done_err)
          fail($sformatf("host B response at %0d with error %0b reaches wr_done at %0d with %0b",
                         b.at, b.err, cycle, u_dut.u_host.wr_done_err));
        if (u_dut.u_host.u_cpl.cpl_cqerr_valid) begin
          int q;
          q = int'(u_dut.u_host.u_cpl.cpl_cqerr_queue);
          $display("ring error: CQ write of queue %0d fails on B at cycle %0d, wr_done at %0d", q,
                   b.at, cycle);
          ring_checks.push_back('{cycle + 3, b.at, q, rerr_prev[q], 1'b1});
        end
      end

      // RING_ERROR rises exactly when due, unless it was set already
      for (int i = ring_checks.size() - 1; i >= 0; i--) begin
        ring_check_t c;
        c = ring_checks[i];
        if (c.due == cycle) begin
          if (!c.was_set && (!u_dut.u_host.cpl_q_rerr[c.queue] || rerr_prev[c.queue]))
            fail($sformatf("RING_ERROR of queue %0d not set exactly at cycle %0d", c.queue, cycle));
          else if (!c.was_set)
            $display("ring error: RING_ERROR of queue %0d set %0d cycles after its %s", c.queue,
                     cycle - c.origin, c.write ? "B response" : "R beat");
          ring_checks.delete(i);
        end
      end
      rerr_prev = u_dut.u_host.cpl_q_rerr;
    end
  end

  function automatic void report_ring_latency();
    $display("host reads: %0d beats, rd_dat at most %0d cycles past the fixed 8 after R",
             host_beats, host_wait_max);
    $display("host writes: %0d B responses, each at wr_done 2 cycles later", host_writes);
  endfunction
`endif

  // watchdog
  always @(posedge clk) begin
    if (cycle > budget && budget > 0)
      $fatal(1, "watchdog: test ran past its budget of %0d cycles", budget);
  end

  // register port tasks
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int order;
    bit aw_done;
    bit w_done;
    order   = $urandom_range(0, 2);
    aw_done = 0;
    w_done  = 0;
    s_axil_awaddr  <= addr;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_awvalid <= (order != 2);
    s_axil_wvalid  <= (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1;
        s_axil_wvalid <= 1'b0;
      end
      if (order == 1 && aw_done && !w_done && !s_axil_wvalid) s_axil_wvalid <= 1'b1;
      if (order == 2 && w_done && !aw_done && !s_axil_awvalid) s_axil_awvalid <= 1'b1;
    end
    repeat ($urandom_range(0, 2)) @(posedge clk);
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    repeat ($urandom_range(0, 2)) @(posedge clk);
    s_axil_rready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  // expected MSI writes, absent for cases that program no MSI
  typedef struct {
    int          queue;
    logic [63:0] addr;
    logic [31:0] data;
    int          count;
    longint      time_;
    int          writes;
    longint      total;
  } msi_t;

  msi_t           msi_expect          [     $];
  int             msi_seen            [QUEUES];
  longint         msi_covered         [QUEUES];

  // completions, collected by phase bit, with the B responses of their writes
  logic   [255:0] cq_seen             [QUEUES] [$];
  longint         cq_time             [QUEUES] [$];
  longint         cq_wait             [QUEUES] [$];
  longint         cq_acked            [QUEUES];
  int             cq_slot             [QUEUES];
  bit             cq_phase            [QUEUES];
  longint         cq_count = 0;
  longint         last_cq = 0;

  // queue shadow, kept from the writes this testbench makes
  logic   [ 63:0] sq_base             [QUEUES];
  logic   [ 63:0] cq_base             [QUEUES];
  longint         cq_polled           [QUEUES];
  int             ring_log            [QUEUES];
  longint         first_doorbell = -1;

  // per queue: first doorbell, and the phase A beats read by then and by its latest completion
  longint         doorbell_at         [QUEUES];
  longint         last_doorbell       [QUEUES];
  longint         phase_a_from        [QUEUES];
  longint         phase_a_to          [QUEUES];

  // sq entries fetched and answered per queue, counted from the bursts that fall in each ring,
  // the cycle of the first one answered with an error, and the counts at the last SIZE write,
  // from which a ring numbers its entries
  longint         sq_fetched          [QUEUES];
  longint         sq_landed           [QUEUES];
  longint         sq_error_at         [QUEUES];
  longint         fetched_at_size     [QUEUES];
  longint         landed_at_size      [QUEUES];
  longint         done_at_size        [QUEUES];

  function automatic void shadow(logic [15:0] addr, logic [31:0] data);
    int q;
    if (addr < 16'h1000 || addr >= 16'h2000) return;
    q = int'(addr[11:6]);
    cq_polled[q] = -1;
    case (addr[5:0])
      6'h00:   sq_base[q][31:0] = data;
      6'h04:   sq_base[q][63:32] = data;
      6'h08:   cq_base[q][31:0] = data;
      6'h0C:   cq_base[q][63:32] = data;
      6'h10: begin
        ring_log[q] = int'(data[3:0]);
        cq_slot[q]  = 0;
        cq_phase[q] = 1'b1;
        fetched_at_size[q] = sq_fetched[q];
        landed_at_size[q] = sq_landed[q];
        done_at_size[q] = cq_seen[q].size();
      end
      6'h18: begin
        last_doorbell[q] = cycle;
        if (first_doorbell < 0) first_doorbell = cycle;
        if (doorbell_at[q] < 0) begin
          doorbell_at[q]  = cycle;
          phase_a_from[q] = u_mem.rd_id_beats[PHASE_A_ID];
          phase_a_to[q]   = phase_a_from[q];
        end
      end
      default: ;
    endcase
  endfunction

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] expect_resp);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != expect_resp)
      fail($sformatf("write %04h = %08h answered %0d, expected %0d", addr, data, resp, expect_resp
           ));
    if (resp == 2'b00) shadow(addr, data);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read %04h answered %0d", addr, resp));
  endtask

  task automatic wait_reg(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] value);
    logic [31:0] data;
    forever begin
      read_reg(addr, data);
      if ((data & mask) == value) break;
      repeat (32) @(posedge clk);
    end
  endtask

  // reads back to back until a bit under the mask is set
  task automatic wait_any(input logic [15:0] addr, input logic [31:0] mask);
    logic [31:0] data;
    do read_reg(addr, data); while ((data & mask) == 0);
    $display("register %04h reads %08h at cycle %0d", addr, data, cycle);
  endtask

  // register programming
  function automatic logic [15:0] queue_reg(int q, int offset);
    return 16'(32'h1000 + 32'h40 * q + offset);
  endfunction

  task automatic program_queue(int q, logic [63:0] sq, logic [63:0] cq, int size, int weight);
    write_reg(queue_reg(q, 'h00), sq[31:0], 2'b00);
    write_reg(queue_reg(q, 'h04), sq[63:32], 2'b00);
    write_reg(queue_reg(q, 'h08), cq[31:0], 2'b00);
    write_reg(queue_reg(q, 'h0C), cq[63:32], 2'b00);
    write_reg(queue_reg(q, 'h10), size, 2'b00);
    write_reg(queue_reg(q, 'h14), 32'h1 | (weight << 8), 2'b00);
  endtask

  task automatic program_pool(int f, logic [63:0] ring, int size, int bufsize, int prod);
    logic [15:0] page;
    page = 16'(32'h3000 + 32'h40 * f);
    write_reg(page + 16'h00, ring[31:0], 2'b00);
    write_reg(page + 16'h04, ring[63:32], 2'b00);
    write_reg(page + 16'h08, size, 2'b00);
    write_reg(page + 16'h14, bufsize, 2'b00);
    write_reg(page + 16'h0C, prod, 2'b00);
    write_reg(page + 16'h1C, 32'h1, 2'b00);
  endtask

  task automatic program_policy(int p, logic [31:0] tier_entry, logic [31:0] small_len,
                                logic [2:0] repl);
    logic [15:0] page;
    page = 16'(32'h2000 + 32'h40 * p);
    for (int t = 0; t < 4; t++) begin
      write_reg(page + 16'(8 * t), t == 0 ? 32'h0 : 32'hFFFF_FFFF, 2'b00);
      write_reg(page + 16'(8 * t + 4), t == 0 ? 32'h0 : 32'h7FFF_FFFF, 2'b00);
      write_reg(page + 16'(32'h20 + 4 * t), tier_entry, 2'b00);
    end
    write_reg(page + 16'h30, small_len, 2'b00);
    write_reg(page + 16'h34, {29'd0, repl}, 2'b00);
    write_reg(page + 16'h38, 32'h1, 2'b00);
  endtask

  task automatic program_profile(int c, int k, int m, logic [7:0] coef[4][16]);
    logic [15:0] page;
    page = 16'(32'h4000 + 32'h100 * c);
    write_reg(page, 32'(k) | (32'(m) << 8), 2'b00);
    for (int r = 0; r < 4; r++)
      for (int w = 0; w < 4; w++)
        write_reg(page + 16'(32'h40 + 16 * r + 4 * w), {
                  coef[r][4*w+3], coef[r][4*w+2], coef[r][4*w+1], coef[r][4*w]}, 2'b00);
  endtask

  task automatic set_clock(logic [63:0] value, logic [31:0] increment);
    write_reg(16'h0010, value[31:0], 2'b00);
    write_reg(16'h0014, value[63:32], 2'b00);
    write_reg(16'h0018, increment, 2'b00);
  endtask

  task automatic read_clock(output logic [63:0] value);
    read_reg(16'h0010, value[31:0]);
    read_reg(16'h0014, value[63:32]);
  endtask

  // sq entries go straight into the memory model
  function automatic void write_sqe(int q, int slot, logic [511:0] entry);
    logic [63:0] addr;
    addr = {sq_base[q][63:6], 6'd0} + 64'(64 * slot);
    u_mem.write_line(addr, '1, entry);
  endfunction

  task automatic ring_sq(int q, int tail);
    write_reg(queue_reg(q, 'h18), tail, 2'b00);
  endtask

  // ring of each read burst in flight, by ID, so that its beats count as answered SQ entries
  int ar_queue[16][$];

  function automatic int sq_queue_of(logic [63:0] addr);
    for (int q = 0; q < QUEUES; q++) begin
      if (sq_base[q] != 0 && ring_log[q] != 0) begin
        logic [63:0] base;
        base = {sq_base[q][63:6], 6'd0};
        if (addr >= base && addr < base + (64'(64) << ring_log[q])) return q;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) ar_queue[i].delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready)
        ar_queue[m_axi_arid].push_back(sq_queue_of(m_axi_araddr));
      if (m_axi_rvalid && m_axi_rready && ar_queue[m_axi_rid].size() > 0) begin
        int q;
        q = ar_queue[m_axi_rid][0];
        if (q >= 0) begin
          sq_landed[q]++;
          if (m_axi_rresp[1] && sq_error_at[q] < 0) sq_error_at[q] = cycle;
        end
        if (m_axi_rlast) void'(ar_queue[m_axi_rid].pop_front());
      end
    end
  end

  // sq entries fetched
  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (sq_base[q] != 0 && ring_log[q] != 0) begin
          logic [63:0] base;
          logic [63:0] addr;
          base = {sq_base[q][63:6], 6'd0};
          for (int b = 0; b <= int'(m_axi_arlen); b++) begin
            addr = m_axi_araddr + 64'(64 * b);
            if (addr >= base && addr < base + (64'(64) << ring_log[q])) sq_fetched[q]++;
          end
        end
      end
    end
  end

  // cover points of the test plan; each event bumps its count, and a point is hit in a cycle
  // after its count moved
  int status_count[10] = '{default: 0};
  int wrap_count = 0;
  int msi_count = 0;
  int reset_busy_count = 0;

  cp_status_ok: cover property (@(posedge clk) status_count[0] != $past(status_count[0]));
  cp_status_invalid: cover property (@(posedge clk) status_count[1] != $past(status_count[1]));
  cp_status_too_large: cover property (@(posedge clk) status_count[2] != $past(status_count[2]));
  cp_status_no_buffer: cover property (@(posedge clk) status_count[3] != $past(status_count[3]));
  cp_status_pool_error: cover property (@(posedge clk) status_count[4] != $past(status_count[4]));
  cp_status_dma_error: cover property (@(posedge clk) status_count[5] != $past(status_count[5]));
  cp_status_unrecoverable: cover property (@(posedge clk) status_count[6] != $past(status_count[6]));
  cp_status_data_corrupt: cover property (@(posedge clk) status_count[7] != $past(status_count[7]));
  cp_status_unchanged: cover property (@(posedge clk) status_count[8] != $past(status_count[8]));
  cp_status_singular: cover property (@(posedge clk) status_count[9] != $past(status_count[9]));
  cp_cq_wrap: cover property (@(posedge clk) wrap_count != $past(wrap_count));
  cp_msi: cover property (@(posedge clk) msi_count != $past(msi_count));
  cp_reset_busy: cover property (@(posedge clk) reset_busy_count != $past(reset_busy_count));
  cp_read_burst_16: cover property (@(posedge clk) m_axi_arvalid && m_axi_arready &&
                                    m_axi_arlen == 8'd15);
  cp_write_burst_16: cover property (@(posedge clk) m_axi_awvalid && m_axi_awready &&
                                     m_axi_awlen == 8'd15);
  cp_read_error: cover property (@(posedge clk) m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  cp_write_error: cover property (@(posedge clk) m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);
  cp_reads_64: cover property (@(posedge clk) u_mem.rd_outstanding == 64);
  cp_register_refused: cover property (@(posedge clk) s_axil_bvalid && s_axil_bready &&
                                       s_axil_bresp == 2'b10);

  // completion collector
  function automatic void cq_reset();
    for (int q = 0; q < QUEUES; q++) begin
      sq_fetched[q] = 0;
      sq_landed[q] = 0;
      sq_error_at[q] = -1;
      fetched_at_size[q] = 0;
      landed_at_size[q] = 0;
      done_at_size[q] = 0;
      cq_seen[q].delete();
      cq_time[q].delete();
      cq_wait[q].delete();
      cq_acked[q] = 0;
      msi_seen[q] = 0;
      msi_covered[q] = 0;
      cq_slot[q]  = 0;
      cq_phase[q] = 1'b1;
      cq_polled[q] = -1;
      sq_base[q]  = '0;
      cq_base[q]  = '0;
      ring_log[q] = 0;
      doorbell_at[q] = -1;
      last_doorbell[q] = -1;
      phase_a_from[q] = 0;
      phase_a_to[q] = 0;
    end
    cq_count = 0;
    first_doorbell = -1;
  endfunction

  // first-object events of the read path, for the perf report
  longint first_rec = -1;
  longint first_ver_done = -1;
  longint first_dec_cmd = -1;
  longint first_gstr = -1;
  longint first_dst = -1;

  // left out at gate level, where the netlist has none of these internal names
`ifndef TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && first_doorbell >= 0) begin
      if (first_rec < 0 && u_dut.u_get.u_ctl.rec_check) first_rec = cycle;
      if (first_ver_done < 0 && u_dut.u_get.u_ctl.ver_done_valid) first_ver_done = cycle;
      if (first_dec_cmd < 0 && u_dut.u_get.dec_cmd_valid && u_dut.u_get.dec_cmd_ready)
        first_dec_cmd = cycle;
      if (first_gstr < 0 && u_dut.u_get.gstr_valid && u_dut.u_get.gstr_ready) first_gstr = cycle;
      if (first_dst < 0 && u_dut.u_get.dst_dat_valid && u_dut.u_get.dst_dat_ready)
        first_dst = cycle;
    end
  end
`endif

  function automatic logic [255:0] cq_entry(int q, int slot);
    logic [ 63:0] addr;
    logic [511:0] line;
    addr = {cq_base[q][63:5], 5'd0} + 32 * slot;
    line = u_mem.read_line(addr);
    return line[256*addr[5]+:256];
  endfunction

  // a ring is read again only once the memory has been written since its last empty read
  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (cq_base[q] != 0 && ring_log[q] != 0 && cq_polled[q] != u_mem.generation) begin
          logic [255:0] entry;
          entry = cq_entry(q, cq_slot[q]);
          cq_polled[q] = u_mem.generation;
          if (entry[24] == cq_phase[q]) begin
            cq_polled[q] = -1;
            if (entry[23:16] < 10) status_count[entry[19:16]]++;
            if (!entry[24]) wrap_count++;
            cq_seen[q].push_back(entry);
            cq_time[q].push_back(cycle);
            cq_wait[q].push_back(cycle - last_doorbell[q]);
            phase_a_to[q] = u_mem.rd_id_beats[PHASE_A_ID];
            cq_count++;
            last_cq = cycle;
            cq_slot[q]++;
            if (cq_slot[q] == (1 << ring_log[q])) begin
              cq_slot[q]  = 0;
              cq_phase[q] = !cq_phase[q];
            end
          end
        end
      end
    end
  end

  // write bursts followed to their B, for the CQ writes that an MSI must wait for
  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int          halves;
  } wtrack_t;

  wtrack_t aw_track[ $];
  wtrack_t b_track [16] [$];

  function automatic int cq_queue_of(logic [63:0] addr);
    for (int q = 0; q < QUEUES; q++) begin
      if (cq_base[q] != 0 && ring_log[q] != 0 && addr >= {cq_base[q][63:5], 5'd0} &&
          addr < {cq_base[q][63:5], 5'd0} + (64'd32 << ring_log[q]))
        return q;
    end
    return -1;
  endfunction

  // an MSI waits for the B of every CQ entry it covers, and one closed by time comes no
  // earlier than COAL.time after the oldest of them
  function automatic void msi_issued(int index);
    msi_t   m;
    int     q;
    int     number;
    longint need;
    longint first;
    m = msi_expect[index];
    q = m.queue;
    msi_count++;
    msi_seen[q]++;
    number = msi_seen[q];
    msi_covered[q] = cq_acked[q];
    need   = longint'(number) * m.count;
    if (need > m.total) need = m.total;
    $display("MSI %0d of queue %0d at cycle %0d, %0d CQ entries acknowledged", number, q, cycle,
             cq_acked[q]);
    if (number > m.writes) fail($sformatf("queue %0d: MSI %0d, expected %0d", q, number, m.writes));
    if (cq_acked[q] < need)
      fail($sformatf(
           "queue %0d: MSI %0d issued with %0d CQ entries acknowledged, expected at least %0d",
           q,
           number,
           cq_acked[q],
           need
           ));
    if (longint'(number) * m.count > m.total && (number - 1) * m.count < cq_time[q].size()) begin
      first = cq_time[q][(number-1)*m.count];
      if (cycle + 64 < first + m.time_)
        fail($sformatf(
             "queue %0d: MSI %0d at cycle %0d, the oldest entry it covers landed at %0d",
             q,
             number,
             cycle,
             first
             ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_track.delete();
      for (int i = 0; i < 16; i++) b_track[i].delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        wtrack_t t;
        t.id = m_axi_awid;
        t.addr = {m_axi_awaddr[63:6], 6'd0};
        t.halves = 0;
        aw_track.push_back(t);
        foreach (msi_expect[i]) if (m_axi_awaddr[63:6] == msi_expect[i].addr[63:6]) msi_issued(i);
      end

      if (m_axi_wvalid && m_axi_wready && aw_track.size() > 0) begin
        aw_track[0].halves += int'(m_axi_wstrb[31:0] != 0) + int'(m_axi_wstrb[63:32] != 0);
        foreach (msi_expect[i]) begin
          if (aw_track[0].addr[63:6] == msi_expect[i].addr[63:6]) begin
            int offset;
            offset = int'(msi_expect[i].addr[5:0]);
            if (m_axi_wstrb[offset+:4] != 4'hF || m_axi_wdata[8*offset+:32] != msi_expect[i].data)
              fail($sformatf(
                   "queue %0d: MSI beat strobes %h data %h, expected %h at byte %0d",
                   msi_expect[i].queue,
                   m_axi_wstrb,
                   m_axi_wdata[8*offset+:32],
                   msi_expect[i].data,
                   offset
                   ));
          end
        end
        if (m_axi_wlast) begin
          b_track[aw_track[0].id].push_back(aw_track[0]);
          void'(aw_track.pop_front());
        end
      end

      if (m_axi_bvalid && m_axi_bready && b_track[m_axi_bid].size() > 0) begin
        wtrack_t t;
        int q;
        t = b_track[m_axi_bid].pop_front();
        q = cq_queue_of(t.addr);
        if (q >= 0 && m_axi_bresp == 2'b00) cq_acked[q] += longint'(t.halves);
      end
    end
  end

  task automatic wait_msi();
    longint start;
    bit     done;
    if (msi_expect.size() == 0) return;
    start = cycle;
    do begin
      @(posedge clk);
      done = 1;
      foreach (msi_expect[i]) if (!msi_settled(msi_expect[i], start + MSI_WAIT)) done = 0;
    end while (!done && cycle - start < MSI_WAIT);

    // late extra MSIs would show here
    repeat (2000) @(posedge clk);
    foreach (msi_expect[i]) begin
      if (!msi_settled(msi_expect[i], cycle))
        fail($sformatf(
             "queue %0d: %0d MSI writes seen covering %0d of %0d CQ entries, %0d expected",
             msi_expect[i].queue,
             msi_seen[msi_expect[i].queue],
             msi_covered[msi_expect[i].queue],
             msi_expect[i].total,
             msi_expect[i].writes
             ));
    end
  endtask

  // An MSI covers every entry acknowledged before it is issued, so one closed by count can cover
  // more than COAL.count entries and leave fewer for the next. A queue is settled when it has its
  // expected writes, or when fewer than COAL.count entries are left uncovered and their time
  // window does not close before the given cycle.
  function automatic bit msi_settled(msi_t m, longint limit);
    longint left;
    int     q;
    q = m.queue;
    if (msi_seen[q] == m.writes) return 1;
    if (cq_acked[q] < m.total) return 0;
    left = m.total - msi_covered[q];
    if (left == 0) return 1;
    if (left >= m.count || msi_covered[q] >= cq_time[q].size()) return 0;
    return cq_time[q][msi_covered[q]] + m.time_ > limit;
  endfunction

  // case files
  typedef enum {
    STEP_WRITE,
    STEP_WAIT,
    STEP_ANY,
    STEP_READ,
    STEP_READS,
    STEP_POKE,
    STEP_IDLE,
    STEP_HEAD,
    STEP_RING
  } step_kind_e;

  typedef struct {
    step_kind_e   kind;
    logic [15:0]  addr;
    logic [31:0]  value;
    logic [31:0]  mask;
    logic [1:0]   resp;
    logic [63:0]  line_addr;
    logic [63:0]  line_mask;
    logic [511:0] line_data;
  } step_t;

  typedef struct {
    int           queue;
    int           slot;
    logic [63:0]  addr;
    logic [31:0]  mask;
    logic [255:0] data;
  } cqe_t;

  typedef struct {
    int     queue;
    int     jobs;
    longint bytes;
  } reads_t;

  typedef struct {
    int     queue;
    int     index;
    longint value;
  } queue_expect_t;

  step_t setup[$];
  step_t steps[$];
  cqe_t cq_expect[$];
  int busy_expect[$];
  reads_t reads_expect[$];
  queue_expect_t bound_expect[$];
  queue_expect_t fetch_expect[$];

  function automatic int open_file(string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", case_dir, name);
    return fd;
  endfunction

  // each case file closes with "end N", N counting the lines above it
  function automatic void read_table(string name, bit needed, ref string lines[$]);
    int fd;
    string line;
    int count;
    bit ended;
    lines.delete();
    ended = 0;
    count = -1;
    fd = open_file(name);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (ended) $fatal(1, "%s/%s: text after the end line", case_dir, name);
      // x, z, ? and _ pass as digits in a read of %h or %d
      foreach (line[i])
      if (line[i] inside {"x", "X", "z", "Z", "?", "_"}) bad_line(name, line);
      if ($sscanf(line, "end %d", count) == 1) ended = 1;
      else lines.push_back(line);
    end
    $fclose(fd);
    if (!ended) $fatal(1, "%s/%s: no end line", case_dir, name);
    if (count != lines.size())
      $fatal(1, "%s/%s: %0d lines, but the end line counts %0d", case_dir, name, lines.size(),
             count);
    if (needed && lines.size() == 0) $fatal(1, "%s/%s: no expected values", case_dir, name);
  endfunction

  function automatic void bad_line(string name, string line);
    $fatal(1, "%s/%s: line does not parse: %s", case_dir, name, line);
  endfunction

  function automatic void load_memory();
    string lines[$];
    logic [63:0] addr;
    logic [63:0] mask;
    logic [511:0] data;
    u_mem.clear();
    read_table("mem.txt", 1, lines);
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "%h %h %h", addr, mask, data) != 3) bad_line("mem.txt", lines[i]);
      u_mem.write_line(addr, mask, data);
    end
  endfunction

  function automatic void load_steps(string name, ref step_t list[$]);
    step_t s;
    int a;
    int b;
    int c;
    logic [63:0] line_addr;
    logic [63:0] line_mask;
    logic [511:0] line_data;
    string lines[$];
    string line;
    list.delete();
    read_table(name, 0, lines);
    foreach (lines[i]) begin
      line = lines[i];
      if ($sscanf(line, "poke %h %h %h", line_addr, line_mask, line_data) == 3) begin
        s.kind      = STEP_POKE;
        s.addr      = '0;
        s.mask      = '0;
        s.value     = '0;
        s.resp      = 0;
        s.line_addr = line_addr;
        s.line_mask = line_mask;
        s.line_data = line_data;
        list.push_back(s);
      end else if ($sscanf(line, "wr %h %h %d", a, b, c) == 3) begin
        s.kind  = STEP_WRITE;
        s.addr  = 16'(a);
        s.value = b;
        s.mask  = '1;
        s.resp  = 2'(c);
        list.push_back(s);
      end else if ($sscanf(line, "wait %h %h %h", a, b, c) == 3) begin
        s.kind  = STEP_WAIT;
        s.addr  = 16'(a);
        s.mask  = b;
        s.value = c;
        s.resp  = 0;
        list.push_back(s);
      end else if ($sscanf(line, "any %h %h", a, b) == 2) begin
        s.kind  = STEP_ANY;
        s.addr  = 16'(a);
        s.mask  = b;
        s.value = '0;
        s.resp  = 0;
        list.push_back(s);
      end else if ($sscanf(line, "rd %h %h %h", a, b, c) == 3) begin
        s.kind  = STEP_READ;
        s.addr  = 16'(a);
        s.mask  = b;
        s.value = c;
        s.resp  = 0;
        list.push_back(s);
      end else if ($sscanf(line, "reads %d", a) == 1) begin
        s.kind  = STEP_READS;
        s.addr  = '0;
        s.mask  = '0;
        s.value = a;
        s.resp  = 0;
        list.push_back(s);
      end else if ($sscanf(line, "idle %d", a) == 1) begin
        s.kind  = STEP_IDLE;
        s.addr  = '0;
        s.mask  = '0;
        s.value = a;
        s.resp  = 0;
        list.push_back(s);
      end else if ($sscanf(line, "head %d %d", a, b) == 2) begin
        s.kind  = STEP_HEAD;
        s.addr  = 16'(a);
        s.mask  = '0;
        s.value = b;
        s.resp  = 0;
        list.push_back(s);
      end else if ($sscanf(line, "ring %d %d", a, b) == 2) begin
        s.kind  = STEP_RING;
        s.addr  = 16'(a);
        s.mask  = '0;
        s.value = b;
        s.resp  = 0;
        list.push_back(s);
      end else begin
        bad_line(name, line);
      end
    end
  endfunction


  function automatic void load_msi();
    msi_t m;
    string lines[$];
    msi_expect.delete();
    read_table("expect_msi.txt", 0, lines);
    foreach (lines[i]) begin
      if ($sscanf(
              lines[i], "msi %h %h %h %d %d %d", m.queue, m.addr, m.data, m.count, m.time_, m.writes
          ) != 6)
        bad_line("expect_msi.txt", lines[i]);
      m.total = 0;
      msi_expect.push_back(m);
    end
  endfunction

  function automatic void load_case();
    string lines[$];
    string kind;
    logic [63:0] low;
    logic [63:0] high;
    int resp;
    int shortest;
    int longest;
    cqe_t e;
    load_memory();
    load_steps("regs.txt", setup);
    load_steps("steps.txt", steps);
    read_table("errors.txt", 0, lines);
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "err %s %h %h %d", kind, low, high, resp) == 4)
        u_mem.add_error(low, high, kind == "w", 2'(resp));
      else if ($sscanf(lines[i], "slow %h %h %d", low, high, resp) == 3)
        u_mem.set_slow(low, high, resp);
      else if ($sscanf(lines[i], "latency %h %h %d %d", low, high, shortest, longest) == 4)
        u_mem.add_latency(low, high, shortest, longest);
      else bad_line("errors.txt", lines[i]);
    end
    bound_expect.delete();
    fetch_expect.delete();
    read_table("expect_queues.txt", 0, lines);
    foreach (lines[i]) begin
      queue_expect_t x;
      x.index = 0;
      if ($sscanf(lines[i], "bound %d %d %d", x.queue, x.index, x.value) == 3)
        bound_expect.push_back(x);
      else if ($sscanf(lines[i], "fetches %d %d", x.queue, x.value) == 2)
        fetch_expect.push_back(x);
      else bad_line("expect_queues.txt", lines[i]);
    end
    load_msi();
    busy_expect.delete();
    read_table("expect_reset.txt", 0, lines);
    foreach (lines[i]) begin
      int q;
      if ($sscanf(lines[i], "busy %d", q) != 1) bad_line("expect_reset.txt", lines[i]);
      busy_expect.push_back(q);
    end
    cq_expect.delete();
    read_table("expect_cq.txt", 1, lines);
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "cq %h %h %h %h %h", e.queue, e.slot, e.addr, e.mask, e.data) != 5)
        bad_line("expect_cq.txt", lines[i]);
      cq_expect.push_back(e);
    end
    foreach (msi_expect[i]) begin
      foreach (cq_expect[j]) begin
        if (cq_expect[j].queue == msi_expect[i].queue) msi_expect[i].total++;
      end
    end
    reads_expect.delete();
    if (read_check) begin
      reads_t r;
      read_table("expect_reads.txt", 1, lines);
      foreach (lines[i]) begin
        if ($sscanf(lines[i], "reads %d %d %d", r.queue, r.jobs, r.bytes) != 3)
          bad_line("expect_reads.txt", lines[i]);
        reads_expect.push_back(r);
      end
    end
  endfunction

  task automatic run_program();
    foreach (setup[i]) write_reg(setup[i].addr, setup[i].value, setup[i].resp);
  endtask

  task automatic check_reg(input logic [15:0] addr, input logic [31:0] mask,
                           input logic [31:0] value);
    logic [31:0] data;
    read_reg(addr, data);
    if ((data & mask) != value)
      fail($sformatf(
           "step: register %04h reads %08h, expected %08h under %08h", addr, data, value, mask));
  endtask

  task automatic wait_reads(int count);
    longint start;
    start = cycle;
    while (u_mem.rd_outstanding < count && cycle - start < READS_WAIT) @(posedge clk);
    if (u_mem.rd_outstanding < count)
      fail($sformatf("only %0d read bursts in flight, waited for %0d", u_mem.rd_outstanding, count
           ));
    else $display("%0d read bursts in flight at cycle %0d", u_mem.rd_outstanding, cycle);
  endtask

  // SQ_HEAD read while fetches of the queue are unanswered. Counted from the ring's SIZE write,
  // the head must lie between the entries completed and the entries answered
  task automatic check_head(int q, int count);
    logic   [31:0] data;
    longint        start;
    longint        done;
    longint        landed;
    longint        issued;
    longint        entries;
    bit            found;
    start = cycle;
    while (sq_fetched[q] - fetched_at_size[q] < count && cycle - start < READS_WAIT)
      @(posedge clk);
    if (sq_fetched[q] - fetched_at_size[q] < count) begin
      fail($sformatf("queue %0d: only %0d SQ entries read, waited for %0d", q,
                     sq_fetched[q] - fetched_at_size[q], count));
      return;
    end
    done = longint'(cq_seen[q].size()) - done_at_size[q];
    read_reg(queue_reg(q, 'h1C), data);
    landed  = sq_landed[q] - landed_at_size[q];
    issued  = sq_fetched[q] - fetched_at_size[q];
    entries = longint'(1) << ring_log[q];
    $display("queue %0d: SQ_HEAD reads %0d at cycle %0d, %0d entries read, %0d answered, %0d done",
             q, data[15:0], cycle, issued, landed, done);
    if (issued == landed) begin
      fail($sformatf("queue %0d: every SQ read was answered before the SQ_HEAD read ended", q));
      return;
    end
    if (landed - done + 1 >= entries) begin
      fail($sformatf("queue %0d: %0d entries answered and %0d completed leave SQ_HEAD unchecked",
                     q, landed, done));
      return;
    end
    found = 0;
    for (longint h = done; h <= landed; h++) if (h % entries == longint'(data[15:0])) found = 1;
    if (!found)
      fail($sformatf("queue %0d: SQ_HEAD reads %0d with %0d of %0d SQ reads answered", q,
                     data[15:0], landed, issued));
  endtask

  // queue STATUS read back to back from the first SQ read of the queue answered with an error,
  // until RING_ERROR is set or the bound has passed
  task automatic check_ring_error(int q, int bound);
    logic [31:0] data;
    longint      start;
    start = cycle;
    while (sq_error_at[q] < 0 && cycle - start < READS_WAIT) @(posedge clk);
    if (sq_error_at[q] < 0) begin
      fail($sformatf("queue %0d: no SQ read answered with an error", q));
      return;
    end
    do read_reg(queue_reg(q, 'h38), data); while (!data[0] && cycle - sq_error_at[q] <= bound);
    if (data[0] && cycle - sq_error_at[q] <= bound) begin
      $display("queue %0d: RING_ERROR read set at cycle %0d, %0d cycles after the error beat", q,
               cycle, cycle - sq_error_at[q]);
      return;
    end
    fail($sformatf("queue %0d: RING_ERROR not read set within %0d cycles of the error beat at %0d",
                   q, bound, sq_error_at[q]));
    while (!data[0] && cycle - sq_error_at[q] < READS_WAIT) begin
      repeat (32) @(posedge clk);
      read_reg(queue_reg(q, 'h38), data);
    end
    if (data[0])
      $display("queue %0d: RING_ERROR read set at cycle %0d, %0d cycles after the error beat", q,
               cycle, cycle - sq_error_at[q]);
  endtask

  task automatic run_steps();
    foreach (steps[i]) begin
      case (steps[i].kind)
        STEP_WAIT:  wait_reg(steps[i].addr, steps[i].mask, steps[i].value);
        STEP_ANY:   wait_any(steps[i].addr, steps[i].mask);
        STEP_READ:  check_reg(steps[i].addr, steps[i].mask, steps[i].value);
        STEP_READS: wait_reads(int'(steps[i].value));
        STEP_POKE:  u_mem.write_line(steps[i].line_addr, steps[i].line_mask, steps[i].line_data);
        STEP_IDLE:  repeat (int'(steps[i].value)) @(posedge clk);
        STEP_HEAD:  check_head(int'(steps[i].addr), int'(steps[i].value));
        STEP_RING:  check_ring_error(int'(steps[i].addr), int'(steps[i].value));
        default:    write_reg(steps[i].addr, steps[i].value, steps[i].resp);
      endcase
    end
  endtask

  // the first source segment of queue 0 slot 0 answers late
  function automatic void slow_first_source(int extra);
    logic [63:0] sgl;
    logic [63:0] addr;
    logic [31:0] len;
    sgl  = '0;
    addr = '0;
    len  = '0;
    for (int b = 0; b < 8; b++) sgl[8*b+:8] = u_mem.peek(sq_base[0] + 64'(24 + b));
    for (int b = 0; b < 8; b++) addr[8*b+:8] = u_mem.peek(sgl + 64'(b));
    for (int b = 0; b < 4; b++) len[8*b+:8] = u_mem.peek(sgl + 64'(8 + b));
    u_mem.set_slow(addr, addr + 64'(len), extra);
    $display("slow source %h + %0d bytes, %0d extra cycles", addr, len, extra);
  endfunction

  // reset, with every valid and ready output low while it is held
  task automatic hold_reset(int cycles);
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b0;
    if (rst_n) begin
      @(negedge clk);
      rst_n = 1'b0;
    end
    @(posedge clk);
    repeat (cycles) begin
      @(posedge clk);
      if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid)
        fail("register port valid or ready high in reset");
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready)
        fail("memory port valid or ready high in reset");
    end
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // reset values of the registers a case touches
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] value;
  } reg_check_t;

  task automatic check_reset_values();
    logic [31:0] data;
    reg_check_t table_[$];
    table_.push_back('{16'h0000, 32'hFFFFFFFF, VERSION});
    table_.push_back('{16'h0004, 32'hFFFFFFFF, 32'h0});
    table_.push_back('{16'h0008, 32'h00000001, 32'h0});
    table_.push_back('{16'h000C, 32'h0000001F, 32'h0});
    table_.push_back('{16'h0018, 32'hFFFFFFFF, 32'h0});
    table_.push_back('{16'h0010, 32'hFFFFFFFF, 32'h0});
    table_.push_back('{16'h0014, 32'hFFFFFFFF, 32'h0});
    table_.push_back('{16'h001C, 32'hFFFFFFFF, 32'h0});
    for (int q = 0; q < 4; q++) begin
      for (int offset = 0; offset < 16'h38; offset += 4)
      table_.push_back('{queue_reg(q, offset), 32'hFFFFFFFF, 32'h0});
      table_.push_back('{queue_reg(q, 'h38), 32'hFFFF1F01, 32'h0});
    end
    for (int f = 0; f < 4; f++) begin
      for (int offset = 0; offset < 16'h20; offset += 4)
      table_.push_back('{16'(32'h3000 + 32'h40 * f + offset), 32'hFFFFFFFF, 32'h0});
    end
    for (int p = 0; p < 4; p++) table_.push_back('{16'(32'h2038 + 32'h40 * p), 32'h1, 32'h0});
    for (int c = 0; c < 4; c++)
      table_.push_back('{16'(32'h4000 + 32'h100 * c), 32'hFFFFFFFF, 32'h0});
    foreach (table_[i]) begin
      read_reg(table_[i].addr, data);
      if ((data & table_[i].mask) != table_[i].value)
        fail($sformatf(
             "after reset %04h reads %08h, expected %08h under %08h",
             table_[i].addr,
             data,
             table_[i].value,
             table_[i].mask
             ));
    end
  endtask

  // a write and a read presented from the first cycle after reset
  task automatic first_cycle_access();
    logic [ 1:0] wresp;
    logic [ 1:0] rresp;
    logic [31:0] data;
    @(negedge clk);
    rst_n = 1'b1;
    s_axil_awaddr = 16'h1018;
    s_axil_wdata = 32'h0;
    s_axil_wstrb = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    s_axil_araddr = 16'h0000;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    fork
      begin
        while (s_axil_awvalid || s_axil_wvalid) begin
          @(posedge clk);
          if (s_axil_awready) s_axil_awvalid <= 1'b0;
          if (s_axil_wready) s_axil_wvalid <= 1'b0;
        end
        while (!s_axil_bvalid) @(posedge clk);
        wresp = s_axil_bresp;
        s_axil_bready <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 1'b0;
        while (!s_axil_rvalid) @(posedge clk);
        data  = s_axil_rdata;
        rresp = s_axil_rresp;
        s_axil_rready <= 1'b0;
      end
    join
    @(posedge clk);
    if (wresp != 2'b00) fail($sformatf("doorbell in the first cycle answered %0d", wresp));
    if (rresp != 2'b00 || data != VERSION)
      fail($sformatf("VERSION in the first cycle read %08h resp %0d", data, rresp));
    write_reg(16'h1018, 32'h1, 2'b10);
    $display("first-cycle accesses done at cycle %0d", cycle);
  endtask

  // register rules checked before the case runs, away from the case's memory
  localparam logic [63:0] SPARE = 64'h0000_0000_6000_0000;

  task automatic register_checks();
    logic   [ 31:0] data;
    logic   [ 63:0] clock;
    logic   [511:0] sqe;
    logic   [255:0] entry;
    logic   [255:0] expect_entry;
    logic   [  7:0] coef         [4][16];
    longint         reads;
    longint         writes;
    longint         start;

    // ring registers refused while the queue is enabled, doorbells beyond the ring refused
    program_queue(9, SPARE, SPARE + 64'h1000, 2, 1);
    write_reg(queue_reg(9, 'h00), 32'h0, 2'b10);
    write_reg(queue_reg(9, 'h10), 32'h3, 2'b10);
    write_reg(queue_reg(9, 'h18), 32'h4, 2'b10);
    write_reg(queue_reg(9, 'h20), 32'h4, 2'b10);

    // an unknown opcode completes INVALID with no access beyond the SQ fetch and the CQ write
    sqe = '0;
    sqe[7:0] = 8'h07;
    sqe[31:16] = 16'hBEEF;
    sqe[127:64] = 64'd100;
    sqe[287:256] = 32'd1;
    write_sqe(9, 0, sqe);
    write_reg(16'h0004, 32'h1, 2'b00);
    reads  = u_mem.rd_bursts;
    writes = u_mem.wr_bursts;
    ring_sq(9, 1);
    while (cq_seen[9].size() == 0) @(posedge clk);
    wait_reg(16'h000C, 32'h1F, 32'h0);
    entry = cq_seen[9][0];
    expect_entry = '0;
    expect_entry[15:0] = 16'hBEEF;
    expect_entry[23:16] = 8'd1;
    expect_entry[24] = 1'b1;
    expect_entry[55:48] = 8'd9;
    expect_entry[223:192] = 32'd100;
    if (entry[55:0] !== expect_entry[55:0] || entry[223:192] !== expect_entry[223:192])
      fail($sformatf("unknown opcode completed %h, expected %h", entry, expect_entry));
    if (u_mem.rd_bursts != reads + 1 || u_mem.wr_bursts != writes + 1)
      fail($sformatf(
           "unknown opcode took %0d reads and %0d writes",
           u_mem.rd_bursts - reads,
           u_mem.wr_bursts - writes
           ));
    write_reg(queue_reg(9, 'h14), 32'h0, 2'b00);
    write_reg(queue_reg(9, 'h00), 32'h0, 2'b00);
    write_reg(16'h0004, 32'h0, 2'b00);
    cq_seen[9].delete();
    cq_count   = 0;
    cq_base[9] = '0;

    // pool ring registers refused while the pool is enabled
    program_pool(15, SPARE + 64'h2000, 3, 8192, 0);
    write_reg(16'h33C0, 32'h0, 2'b10);
    write_reg(16'h33C8, 32'h4, 2'b10);
    write_reg(16'h33DC, 32'h0, 2'b00);
    write_reg(16'h33C0, 32'h0, 2'b00);

    // profile and policy fields read back as written
    for (int r = 0; r < 4; r++) for (int j = 0; j < 16; j++) coef[r][j] = 8'(16 * r + j + 1);
    program_profile(7, 4, 2, coef);
    read_reg(16'h4700, data);
    if (data[10:0] != 11'h204) fail($sformatf("profile 7 CFG reads %08h", data));
    read_reg(16'h4774, data);
    if (data != 32'h3837_3635) fail($sformatf("profile 7 row 3 word 1 reads %08h", data));
    write_reg(16'h4700, 32'h0, 2'b00);
    program_policy(63, {22'd0, 2'd1, 1'b0, 3'd7, 4'd15}, 32'd4096, 3'd7);
    read_reg(16'h2FE8, data);
    if (data[9:0] != 10'h17F) fail($sformatf("policy 63 TIER2 reads %08h", data));
    read_reg(16'h2FF0, data);
    if (data != 32'd4096) fail($sformatf("policy 63 SMALL reads %08h", data));
    write_reg(16'h2FF8, 32'h0, 2'b00);

    // the clock advances by CLK_INC every cycle, here one nanosecond
    set_clock(64'h0000_0123_0000_0000, 32'h0001_0000);
    start = cycle;
    read_clock(clock);
    if (clock <= 64'h0000_0123_0000_0000 ||
        clock > 64'h0000_0123_0000_0000 + 64'(cycle - start) + 2)
      fail($sformatf("clock reads %h %0d cycles after it was set", clock, cycle - start));
    set_clock(64'h0, 32'h0);
    $display("register checks done at cycle %0d", cycle);
  endtask

  // checks at the end
  task automatic check_cq();
    int index[QUEUES];
    for (int q = 0; q < QUEUES; q++) index[q] = 0;
    foreach (cq_expect[i]) begin
      cqe_t e;
      logic [255:0] got;
      e = cq_expect[i];
      if (index[e.queue] >= cq_seen[e.queue].size()) begin
        fail($sformatf("queue %0d slot %0d: no completion seen", e.queue, e.slot));
        continue;
      end
      got = cq_seen[e.queue][index[e.queue]];
      index[e.queue]++;
      for (int b = 0; b < 32; b++) begin
        if (e.mask[b] && got[8*b+:8] !== e.data[8*b+:8]) begin
          fail($sformatf(
               "queue %0d slot %0d: completion %h, expected %h under mask %08h",
               e.queue,
               e.slot,
               got,
               e.data,
               e.mask
               ));
          break;
        end
      end
    end
    for (int q = 0; q < QUEUES; q++) begin
      if (cq_seen[q].size() > index[q])
        fail($sformatf(
             "queue %0d: %0d completions seen, %0d expected", q, cq_seen[q].size(), index[q]));
    end
  endtask

  task automatic check_memory();
    string text[$];
    logic [63:0] addr;
    logic [63:0] mask;
    logic [511:0] data;
    logic [511:0] got;
    longint lines;
    longint bad;
    lines = 0;
    bad = 0;
    read_table("expect_mem.txt", 1, text);
    foreach (text[i]) begin
      if ($sscanf(text[i], "%h %h %h", addr, mask, data) != 3) bad_line("expect_mem.txt", text[i]);
      lines++;
      got = u_mem.read_line(addr);
      if (mask === '1 && got === data) continue;
      for (int b = 0; b < 64; b++) begin
        if (mask[b] && got[8*b+:8] !== data[8*b+:8]) begin
          bad++;
          if (bad <= longint'(MAX_REPORT))
            $error("memory %h byte %0d: %02h, expected %02h", addr, b, got[8*b+:8], data[8*b+:8]);
          break;
        end
      end
    end
    if (bad > 0) fail($sformatf("%0d of %0d expected lines differ", bad, lines));
    else $display("memory: %0d expected lines match", lines);
  endtask

  task automatic check_regs();
    string lines[$];
    int a;
    int m;
    int v;
    logic [31:0] data;
    read_table("expect_regs.txt", 1, lines);
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "rd %h %h %h", a, m, v) != 3) bad_line("expect_regs.txt", lines[i]);
      // pool refills may still be running when the last job ends
      for (int tries = 0; tries < 64; tries++) begin
        read_reg(16'(a), data);
        if ((data & m) == v) break;
        repeat (64) @(posedge clk);
      end
      if ((data & m) != v)
        fail($sformatf("register %04h reads %08h, expected %08h under %08h", a, data, v, m));
    end
  endtask

  // phase A reads of the whole test against the survivor units of the case
  function automatic void check_reads();
    longint expected;
    longint read;
    int jobs;
    expected = 0;
    jobs = 0;
    foreach (reads_expect[i]) begin
      expected += reads_expect[i].bytes;
      jobs += reads_expect[i].jobs;
    end
    read = 64 * u_mem.rd_id_beats[PHASE_A_ID];
    $display("phase A: %0d bytes read on ID %0d, %0d expected for %0d jobs", read, PHASE_A_ID,
             expected, jobs);
    if (read != expected)
      fail($sformatf("phase A read %0d bytes, expected %0d", read, expected));
  endfunction

  // each queue with completions is a window from its first doorbell to its last completion,
  // taken in doorbell order
  function automatic void report_windows();
    bit     taken   [QUEUES];
    int     previous;
    int     q;
    int     jobs;
    longint bytes;
    longint cycles;
    longint read;
    real    rate;
    previous = -1;
    for (int c = 0; c < QUEUES; c++) taken[c] = 0;
    forever begin
      q = -1;
      for (int c = 0; c < QUEUES; c++)
      if (!taken[c] && cq_time[c].size() > 0 && (q < 0 || doorbell_at[c] < doorbell_at[q])) q = c;
      if (q < 0) break;
      taken[q] = 1;

      // a window must not overlap the one before, or its counts would mix
      if (previous >= 0 && doorbell_at[q] < cq_time[previous][cq_time[previous].size()-1])
        fail($sformatf("window of queue %0d opens at cycle %0d, before queue %0d ends at %0d", q,
                       doorbell_at[q], previous,
                       cq_time[previous][cq_time[previous].size()-1]));

      bytes = 0;
      jobs  = 0;
      foreach (cq_expect[i]) begin
        if (cq_expect[i].queue == q) begin
          bytes += longint'(cq_expect[i].data[223:192]);
          jobs++;
        end
      end
      cycles = cq_time[q][cq_time[q].size()-1] - doorbell_at[q];
      rate = real'(bytes) / real'(cycles);
      read = 64 * (phase_a_to[q] - phase_a_from[q]);
      if (perf_target > 0)
        $display("perf: queue %0d: %0d object bytes in %0d cycles, %.2f bytes per cycle (target %.1f)",
                 q, bytes, cycles, rate, perf_target);
      else
        $display("perf: queue %0d: %0d object bytes in %0d cycles, %.2f bytes per cycle (no target)",
                 q, bytes, cycles, rate);
      $display("perf: queue %0d: phase A read %0d bytes for %0d jobs, %0d per job", q, read, jobs,
               read / longint'(jobs > 0 ? jobs : 1));
      if (perf_target > 0 && rate < perf_target)
        fail($sformatf("queue %0d: throughput below target", q));
      if (read_check) begin
        longint expected;
        expected = 0;
        foreach (reads_expect[i]) if (reads_expect[i].queue == q) expected += reads_expect[i].bytes;
        if (read != expected)
          fail($sformatf("queue %0d: phase A read %0d bytes, expected %0d", q, read, expected));
      end
      previous = q;
    end
  endfunction

  // completion times against the bounds of the case, and SQ reads against the model's fetches
  function automatic void check_queues();
    foreach (bound_expect[i]) begin
      int q;
      int seen;
      q = bound_expect[i].queue;
      seen = 0;
      for (int j = 0; j < cq_seen[q].size(); j++) begin
        if (int'(cq_seen[q][j][47:32]) == bound_expect[i].index) begin
          seen++;
          $display("queue %0d: SQ %0d completed %0d cycles after its doorbell, bound %0d", q,
                   bound_expect[i].index, cq_wait[q][j], bound_expect[i].value);
          if (cq_wait[q][j] > bound_expect[i].value)
            fail($sformatf("queue %0d: SQ %0d completed %0d cycles after its doorbell, bound %0d",
                           q, bound_expect[i].index, cq_wait[q][j], bound_expect[i].value));
        end
      end
      if (seen == 0)
        fail($sformatf("queue %0d: no completion of SQ %0d to bound", q, bound_expect[i].index));
    end
    foreach (fetch_expect[i]) begin
      int q;
      q = fetch_expect[i].queue;
      if (sq_fetched[q] != fetch_expect[i].value)
        fail($sformatf("queue %0d: %0d SQ entries read, expected %0d", q, sq_fetched[q],
                       fetch_expect[i].value));
    end
  endfunction

  task automatic wait_completions();
    while (cq_count < longint'(cq_expect.size())) @(posedge clk);
  endtask

  task automatic run_case();
    run_program();
    if (slow_source > 0) slow_first_source(slow_source);
    run_steps();
    wait_completions();
  endtask

  initial begin
    longint bytes;
    real rate;

    read_knobs();
    cq_reset();

    load_case();
    $display("case %s: %0d register writes, %0d steps, %0d completions expected", case_dir,
             setup.size(), steps.size(), cq_expect.size());

    hold_reset(16);
    if (first_cycle) begin
      first_cycle_access();
      register_checks();
    end else begin
      release_reset();
    end
    repeat (4) @(posedge clk);

    // reset in mid-traffic, then the whole case again from the same image
    if (reset_after == 0 && busy_expect.size() > 0)
      fail("the case names calls in flight at a reset, but the test has no reset");
    if (reset_after > 0) begin
      fork
        run_case();
        while (cq_count < longint'(reset_after) || u_mem.outstanding() == 0) @(posedge clk);
      join_any
      disable fork;
      $display("reset at cycle %0d with %0d completions seen and %0d bursts in flight", cycle,
               cq_count, u_mem.outstanding());
      if (cq_count >= longint'(cq_expect.size())) fail("every completion arrived before the reset");
      foreach (busy_expect[i]) begin
        int q;
        q = busy_expect[i];
        $display("reset: queue %0d has %0d entries fetched and %0d completed", q, sq_fetched[q],
                 cq_seen[q].size());
        if (sq_fetched[q] <= longint'(cq_seen[q].size()))
          fail($sformatf("queue %0d has no call in flight at the reset", q));
      end
      reset_busy_count++;
      hold_reset(8);
      load_memory();
      cq_reset();
      if (first_cycle) first_cycle_access();
      else release_reset();
      check_reset_values();
    end

    run_case();
    wait_msi();
    check_cq();
    check_queues();
    check_memory();
    check_regs();

    $display("memory: %0d read bursts (%0d beats), %0d write bursts (%0d beats), peak %0d/%0d",
             u_mem.rd_bursts, u_mem.rd_beats, u_mem.wr_bursts, u_mem.wr_beats, u_mem.rd_peak,
             u_mem.wr_peak);
    if (u_mem.faults > 0) fail($sformatf("%0d AXI protocol faults", u_mem.faults));
    if (u_mem.rd_peak > 64 || u_mem.wr_peak > 64)
      fail($sformatf("peaks of %0d reads and %0d writes outstanding", u_mem.rd_peak, u_mem.wr_peak
           ));
    if (u_mem.rd_peak < peak_min && u_mem.wr_peak < peak_min)
      fail($sformatf(
           "peaks of %0d reads and %0d writes stayed below %0d",
           u_mem.rd_peak,
           u_mem.wr_peak,
           peak_min
           ));
    if (u_mem.w_gaps > 0) fail($sformatf("%0d gaps inside write bursts", u_mem.w_gaps));

    if (read_check) check_reads();

    // a negative target reports the rate without a floor
    if (perf_target != 0) begin
      bytes = 0;
      foreach (cq_expect[i]) bytes += longint'(cq_expect[i].data[223:192]);
      rate = real'(bytes) / real'(last_cq - first_doorbell);
      if (perf_windows)
        report_windows();
      else if (perf_target > 0)
        $display("perf: %0d object bytes in %0d cycles, %.2f bytes per cycle (target %.1f)",
                 bytes, last_cq - first_doorbell, rate, perf_target);
      else
        $display("perf: %0d object bytes in %0d cycles, %.2f bytes per cycle (no target)", bytes,
                 last_cq - first_doorbell, rate);
      if (!perf_windows && perf_target > 0 && rate < perf_target) fail("throughput below target");
      $display("perf: phase A read %0d bytes (read ID %0d)", 64 * u_mem.rd_id_beats[PHASE_A_ID],
               PHASE_A_ID);

      for (int q = 0; q < QUEUES; q++)
      for (int i = 0; i < cq_time[q].size(); i++)
      $display("perf: queue %0d completion %0d at cycle %0d", q, i, cq_time[q][i] - first_doorbell);

      $display("perf: first object: record checked at %0d, verify done at %0d, dec_cmd at %0d",
               first_rec - first_doorbell, first_ver_done - first_doorbell,
               first_dec_cmd - first_doorbell);
      $display("perf: first object: compressed stream at %0d, first output at cycle %0d",
               first_gstr - first_doorbell, first_dst - first_doorbell);

      // rate after the first completion, without the pipeline fill
      if (!perf_windows && cq_count > 1 && cq_expect.size() > 1) begin
        longint first_cq;
        longint rest;
        first_cq = -1;
        for (int q = 0; q < QUEUES; q++)
        if (cq_time[q].size() > 0 && (first_cq < 0 || cq_time[q][0] < first_cq))
          first_cq = cq_time[q][0];
        rest = bytes - longint'(cq_expect[0].data[223:192]);
        $display("perf: %0d bytes after the first completion in %0d cycles, %.2f bytes per cycle",
                 rest, last_cq - first_cq, real'(rest) / real'(last_cq - first_cq));
      end
    end

`ifndef TB_NETLIST
    report_ring_latency();
`endif
    $display("finished at cycle %0d", cycle);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule

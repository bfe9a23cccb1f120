// covers: REQ-HOST-013 REQ-HOST-014 REQ-HOST-016 REQ-HOST-017 REQ-HOST-027
module tb_en_host_cpl;

  `include "en_defs.vh"

  localparam int Queues = 64;
  localparam int MaxCycles = 400000;

  // error kinds of the ring error case
  localparam int FetchError = 0;
  localparam int WriteError = 1;

  logic clk;
  logic rst_n;

  logic [Queues*4-1:0] cfg_q_size;
  logic [Queues*59-1:0] cfg_q_cq_base;
  logic [Queues*12-1:0] cfg_q_cq_head;
  logic [Queues*62-1:0] cfg_q_msi_addr;
  logic [Queues*32-1:0] cfg_q_msi_data;
  logic [Queues*32-1:0] cfg_q_coal;
  logic [Queues-1:0] cfg_q_reset;
  logic [Queues-1:0] cfg_q_rerr_clear;
  logic cfg_msi_error_clear;
  logic [Queues*8-1:0] cfg_q_coal_count;
  logic ctx_rd_req;
  logic [5:0] ctx_rd_queue;
  logic [58:0] ctx_cq_base;
  logic [61:0] ctx_msi_addr;
  logic [31:0] ctx_msi_data;
  logic [23:0] ctx_coal_time;
  logic alloc_valid;
  logic [3:0] alloc_job;
  logic [5:0] alloc_queue;
  logic [11:0] alloc_index;
  logic dec_valid;
  logic [3:0] dec_job;
  logic dec_err;
  logic dec_invalid;
  logic [15:0] dec_cmd_id;
  logic [31:0] dec_len;
  logic tcpl_ready;
  logic scpl_ready;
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
  logic [Queues-1:0] cpl_q_rerr;
  logic cpl_cqerr_valid;
  logic [5:0] cpl_cqerr_queue;
  logic [Queues-1:0] cpl_q_room;
  logic [15:0] cpl_slot_free;
  logic [Queues*12-1:0] sts_q_cq_tail;
  logic [Queues*16-1:0] sts_q_lost;
  logic [Queues*5-1:0] sts_q_inflight;
  logic [4:0] sts_jobs;
  logic sts_msi_error;

  // queue context read, every request granted and answered in the next cycle
  always_ff @(posedge clk) begin
    if (ctx_rd_req) begin
      ctx_cq_base   <= cfg_q_cq_base[ctx_rd_queue*59+:59];
      ctx_msi_addr  <= cfg_q_msi_addr[ctx_rd_queue*62+:62];
      ctx_msi_data  <= cfg_q_msi_data[ctx_rd_queue*32+:32];
      ctx_coal_time <= cfg_q_coal[ctx_rd_queue*32+8+:24];
    end
  end

  always_comb begin
    for (int q = 0; q < Queues; q++) cfg_q_coal_count[q*8+:8] = cfg_q_coal[q*32+:8];
  end

  en_host_cpl #(
      .QUEUES(Queues),
      .SLOTS (16)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_q_size         (cfg_q_size),
      .cfg_q_cq_head      (cfg_q_cq_head),
      .cfg_q_coal_count   (cfg_q_coal_count),
      .cfg_q_reset        (cfg_q_reset),
      .cfg_q_rerr_clear   (cfg_q_rerr_clear),
      .cfg_msi_error_clear(cfg_msi_error_clear),
      .ctx_rd_req         (ctx_rd_req),
      .ctx_rd_queue       (ctx_rd_queue),
      .ctx_rd_grant       (ctx_rd_req),
      .ctx_cq_base        (ctx_cq_base),
      .ctx_msi_addr       (ctx_msi_addr),
      .ctx_msi_data       (ctx_msi_data),
      .ctx_coal_time      (ctx_coal_time),
      .alloc_valid        (alloc_valid),
      .alloc_job          (alloc_job),
      .alloc_queue        (alloc_queue),
      .alloc_index        (alloc_index),
      .dec_valid          (dec_valid),
      .dec_job            (dec_job),
      .dec_err            (dec_err),
      .dec_invalid        (dec_invalid),
      .dec_cmd_id         (dec_cmd_id),
      .dec_len            (dec_len),
      .tcpl_valid         (1'b0),
      .tcpl_ready         (tcpl_ready),
      .tcpl_job           (4'd0),
      .tcpl_status        (8'd0),
      .scpl_valid         (1'b0),
      .scpl_ready         (scpl_ready),
      .scpl_job           (4'd0),
      .scpl_tier          (2'd0),
      .scpl_profile       (3'd0),
      .scpl_unit          (2'd0),
      .scpl_pool          (4'd0),
      .scpl_k             (5'd0),
      .scpl_m             (3'd0),
      .scpl_clen          (32'd0),
      .gcpl_valid         (1'b0),
      .gcpl_ready         (),
      .gcpl_job           (4'd0),
      .gcpl_status        (8'd0),
      .gcpl_tier          (2'd0),
      .gcpl_profile       (3'd0),
      .gcpl_unit          (2'd0),
      .gcpl_pool          (4'd0),
      .gcpl_clen          (32'd0),
      .gcpl_len           (32'd0),
      .gcpl_result        (64'd0),
      .gcpl_rel           (1'b0),
      .job_busy           (16'd0),
      .job_err            (16'd0),
      .jrel_valid         (jrel_valid),
      .jrel_job           (jrel_job),
      .jrel_abort         (jrel_abort),
      .wr_cmd_valid       (wr_cmd_valid),
      .wr_cmd_ready       (wr_cmd_ready),
      .wr_cmd_addr        (wr_cmd_addr),
      .wr_cmd_len         (wr_cmd_len),
      .wr_cmd_job         (wr_cmd_job),
      .wr_cmd_tagged      (wr_cmd_tagged),
      .wr_dat_valid       (wr_dat_valid),
      .wr_dat_ready       (wr_dat_ready),
      .wr_dat_data        (wr_dat_data),
      .wr_dat_last        (wr_dat_last),
      .wr_done_valid      (wr_done_valid),
      .wr_done_err        (wr_done_err),
      .cpl_q_rerr         (cpl_q_rerr),
      .cpl_cqerr_valid    (cpl_cqerr_valid),
      .cpl_cqerr_queue    (cpl_cqerr_queue),
      .cpl_q_room         (cpl_q_room),
      .cpl_slot_free      (cpl_slot_free),
      .sts_q_cq_tail      (sts_q_cq_tail),
      .sts_q_lost         (sts_q_lost),
      .sts_q_inflight     (sts_q_inflight),
      .sts_jobs           (sts_jobs),
      .sts_msi_error      (sts_msi_error)
  );

  // clock and watchdog
  longint cycle = 0;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: test ran past %0d cycles", MaxCycles);
  end

  function automatic longint unsigned cq_base(int q);
    return 64'h0000_0020_0000_0000 + 64'h10_0000 * q;
  endfunction

  function automatic longint unsigned msi_addr(int q);
    return 64'h0000_0030_0000_0000 + 64'h100 * q + 4;
  endfunction

  // write client: every command is logged, dones are released by the case
  typedef struct {
    longint cycle;
    longint unsigned addr;
    int len;
    bit [255:0] data;
  } write_t;

  write_t writes[$];
  int done_owed;
  int done_sent;
  longint done_from;
  int done_spacing;
  int done_err_first;
  longint done_last;
  int collisions;

  always @(posedge clk) begin
    if (rst_n && wr_cmd_valid && wr_cmd_ready) begin
      automatic write_t w;
      if (!wr_dat_valid || !wr_dat_ready) begin
        $error("write command taken without its data word");
        errors++;
      end
      w.cycle = cycle;
      w.addr  = wr_cmd_addr;
      w.len   = wr_cmd_len;
      w.data  = wr_dat_data;
      writes.push_back(w);
      done_owed++;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
    end else begin
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      if (done_owed > done_sent && cycle >= done_from && cycle >= done_last + done_spacing) begin
        wr_done_valid <= 1'b1;
        wr_done_err   <= done_sent == 0 && done_err_first != 0;
        done_sent++;
        done_last = cycle;
      end
    end
  end

  // a done of the queue and a dropped entry of the queue in the same cycle, and the slot of a
  // failed write freed together with either
  int free_collisions;

  always @(posedge clk) begin
    if (rst_n && dut.done_valid_s1 && dut.done_kind_s1 == 1'b0 && dut.wr_drop &&
        dut.done_queue_s1 == dut.wr_queue)
      collisions++;
    if (rst_n && dut.cqerr_s2 && ((dut.wr_drop && dut.wr_queue == dut.cqerr_queue_s2) ||
        (dut.done_valid_s1 && dut.done_kind_s1 == 1'b0 && dut.done_queue_s1 == dut.cqerr_queue_s2)))
      free_collisions++;
  end

  // a failed cq write names its queue in the cycle of its done and sets RING_ERROR three cycles
  // later, with the failed entry's slot freed in that cycle
  int err_queue;
  longint cqerr_at;
  int cqerr_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      cqerr_at = -1;
    end else begin
      if (cpl_cqerr_valid != (wr_done_valid && wr_done_err) ||
          (cpl_cqerr_valid && cpl_cqerr_queue != err_queue)) begin
        $error("done %0b err %0b named as a cq write error %0b of queue %0d", wr_done_valid,
               wr_done_err, cpl_cqerr_valid, cpl_cqerr_queue);
        errors++;
      end
      if (cpl_cqerr_valid && cqerr_at < 0) cqerr_at = cycle;
      if (cqerr_at >= 0 && cycle - cqerr_at < 3 &&
          (cpl_q_rerr[err_queue] || !dut.job_live[0])) begin
        $error("RING_ERROR %0b or the failed slot freed %0d cycles after the cq write error",
               cpl_q_rerr[err_queue], cycle - cqerr_at);
        errors++;
      end
      if (cqerr_at >= 0 && cycle - cqerr_at == 3) begin
        if (!cpl_q_rerr[err_queue] || dut.job_live[0]) begin
          $error("RING_ERROR %0b and the failed slot live %0b three cycles after the error",
                 cpl_q_rerr[err_queue], dut.job_live[0]);
          errors++;
        end
        cqerr_checked++;
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    dec_valid = 1'b0;
    dec_err = 1'b0;
    dec_invalid = 1'b0;
    cfg_q_reset = '0;
    cfg_q_rerr_clear = '0;
    cfg_msi_error_clear = 1'b0;
    wr_cmd_ready = 1'b1;
    wr_dat_ready = 1'b1;
    writes.delete();
    done_owed = 0;
    done_sent = 0;
    done_from = 0;
    done_spacing = 1;
    done_err_first = 0;
    done_last = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);
    @(negedge clk);
  endtask

  // one slot taken for queue q at SQ index idx, as the fetch commit does
  task automatic alloc(int job, int q, int idx);
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_job   = job;
    alloc_queue = q;
    alloc_index = idx;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // the entry of a slot returns, well formed but INVALID or with a fetch error
  task automatic decode(int job, bit err);
    @(negedge clk);
    dec_valid   = 1'b1;
    dec_job     = job;
    dec_err     = err;
    dec_invalid = !err;
    dec_cmd_id  = 16'hC000 + job;
    dec_len     = 32'd100 + job;
    @(negedge clk);
    dec_valid = 1'b0;
    dec_err   = 1'b0;
  endtask

  function automatic int cq_writes(int q);
    int n = 0;
    foreach (writes[i])
    if (writes[i].len == 32 && writes[i].addr >= cq_base(
            q
        ) && writes[i].addr < cq_base(
            q
        ) + 64'h10_0000)
      n++;
    return n;
  endfunction

  function automatic int msi_writes(int q);
    int n = 0;
    foreach (writes[i]) if (writes[i].len == 4 && writes[i].addr == msi_addr(q)) n++;
    return n;
  endfunction

  // the n-th CQ entry of queue q at SQ index idx of the given slot
  task automatic check_entry(int n, int q, int idx, int job);
    bit [255:0] want;
    int seen = 0;
    want = '0;
    want[EN_CQE_CMDID+:16] = 16'hC000 + job;
    want[EN_CQE_STATUS+:8] = EN_ST_INVALID;
    want[EN_CQE_PHASE+:8] = 8'd1;
    want[EN_CQE_SQIDX+:16] = idx;
    want[EN_CQE_QUEUE+:8] = q;
    want[EN_CQE_LEN+:32] = 32'd100 + job;
    foreach (writes[i]) begin
      if (writes[i].len == 32 && writes[i].addr >= cq_base(
              q
          ) && writes[i].addr < cq_base(
              q
          ) + 64'h10_0000) begin
        if (seen == n) begin
          if (writes[i].addr != cq_base(q) + 32 * idx || writes[i].data !== want) begin
            $error("queue %0d cq entry %0d at 0x%h:\n got  %h\n want %h", q, n, writes[i].addr,
                   writes[i].data, want);
            errors++;
          end
        end
        seen++;
      end
    end
  endtask

  task automatic setup_queue(int q, int coal);
    cfg_q_size[q*4+:4] = 4'd6;
    cfg_q_cq_base[q*59+:59] = cq_base(q) >> 5;
    cfg_q_cq_head[q*12+:12] = 12'd0;
    cfg_q_msi_addr[q*62+:62] = msi_addr(q) >> 2;
    cfg_q_msi_data[q*32+:32] = 32'hD000_0000 + q;
    cfg_q_coal[q*32+:32] = coal;
  endtask

  // a ring error while earlier entries of the queue wait for their B response, with the
  // responses swept across the cycles in which the lost entries are dropped
  task automatic ring_error_run(int kind, int queue, int early, int lost, int delay, int spacing);
    int total;
    int written;
    int lost_index;
    do_reset();
    err_queue = queue;
    setup_queue(queue, 0);
    total = early + lost;
    done_spacing = spacing;
    done_from = MaxCycles;
    for (int j = 0; j < total; j++) alloc(j, queue, j);
    if (sts_q_inflight[queue*5+:5] != total) begin
      $error("queue %0d counts %0d jobs after %0d allocations", queue, sts_q_inflight[queue*5+:5],
             total);
      errors++;
    end

    if (kind == FetchError) begin
      // earlier entries written, their B responses held back
      for (int j = 0; j < early; j++) decode(j, 0);
      while (writes.size() < early) @(posedge clk);
      decode(early, 1);
      done_from = cycle + delay;
      for (int j = early + 1; j < total; j++) decode(j, 0);
      lost_index = early;
    end else begin
      // the first entry fails, the later ones are written or dropped
      done_err_first = 1;
      for (int j = 0; j < total; j++) decode(j, 0);
      while (writes.size() < 1) @(posedge clk);
      done_from  = cycle + delay;
      lost_index = 0;
    end

    wait_cycles(200);
    written = cq_writes(queue);
    if (kind == FetchError && written != early) begin
      $error("fetch error run: %0d cq entries for %0d written before the error", written, early);
      errors++;
    end
    if (written < 1 || written > total) begin
      $error("%0d cq entries for %0d jobs", written, total);
      errors++;
    end
    for (int n = 0; n < written; n++) check_entry(n, queue, n, n);
    if (done_sent != done_owed) begin
      $error("%0d dones sent for %0d writes", done_sent, done_owed);
      errors++;
    end
    if (sts_q_inflight[queue*5+:5] != 0 || sts_jobs != 0 || cpl_slot_free != 16'hFFFF) begin
      $error("kind %0d delay %0d: queue %0d counts %0d jobs, %0d slots taken, free 0x%h", kind,
             delay, queue, sts_q_inflight[queue*5+:5], sts_jobs, cpl_slot_free);
      errors++;
    end
    if (!cpl_q_rerr[queue] || sts_q_lost[queue*16+:16] != lost_index) begin
      $error("queue %0d ring error %0b lost index %0d, expected 1 and %0d", queue,
             cpl_q_rerr[queue], sts_q_lost[queue*16+:16], lost_index);
      errors++;
    end

    // the queue restarts from a fresh ring
    @(negedge clk);
    cfg_q_rerr_clear[queue] = 1'b1;
    cfg_q_reset[queue] = 1'b1;
    @(negedge clk);
    cfg_q_rerr_clear[queue] = 1'b0;
    cfg_q_reset[queue] = 1'b0;
    done_err_first = 0;
    alloc(3, queue, 0);
    decode(3, 0);
    wait_cycles(60);
    if (cq_writes(
            queue
        ) != written + 1 || cpl_q_rerr[queue] || sts_q_inflight[queue*5+:5] != 0 ||
            sts_jobs != 0) begin
      $error("queue %0d after restart: %0d cq entries, ring error %0b, %0d jobs", queue, cq_writes(
             queue) - written, cpl_q_rerr[queue], sts_q_inflight[queue*5+:5]);
      errors++;
    end
    begin
      write_t w = writes[$];
      if (w.addr != cq_base(
              queue
          ) || w.data[EN_CQE_CMDID+:16] != 16'hC003 || w.data[EN_CQE_PHASE+:8] != 8'd1) begin
        $error("queue %0d restart entry at 0x%h cmd_id 0x%h", queue, w.addr,
               w.data[EN_CQE_CMDID+:16]);
        errors++;
      end
    end
  endtask

  task automatic case_ring_error();
    int spacings [3] = '{1, 3, 4};
    int runs = 0;
    for (int kind = FetchError; kind <= WriteError; kind++) begin
      int kind_collisions;
      kind_collisions = collisions;
      for (int delay = 0; delay < 16; delay++) begin
        foreach (spacings[s]) begin
          ring_error_run(kind, (7 * runs + 5) % Queues, kind == FetchError ? 3 : 4,
                         kind == FetchError ? 5 : 6, delay, spacings[s]);
          runs++;
        end
      end
      kind_collisions = collisions - kind_collisions;
      $display("ring error kind %0d: %0d cycles with a done and a drop of one queue", kind,
               kind_collisions);
      if (kind_collisions == 0) begin
        $error("ring error kind %0d never lined a done up with a drop", kind);
        errors++;
      end
    end
    $display("%0d cq write errors timed, %0d cycles freeing a failed write's slot with another",
             cqerr_checked, free_collisions);
    if (cqerr_checked != runs / 2 || free_collisions == 0) begin
      $error("%0d of %0d cq write errors timed, %0d slots freed together", cqerr_checked, runs / 2,
             free_collisions);
      errors++;
    end
  endtask

  // two coalesced entries, the second counted around the deadline set by the first
  task automatic case_msi_deadline();
    int times[4] = '{1, 3, 40, 100};
    int limit = 40;
    longint worst = 0;
    foreach (times[t]) begin
      for (int gap = times[t] - 3; gap <= times[t] + 3; gap++) begin
        int queue;
        longint first_done;
        longint msi_cycle;
        if (gap < 1) continue;
        queue = (gap * 5 + t) % Queues;
        do_reset();
        setup_queue(queue, {times[t][23:0], 8'd8});
        done_from = MaxCycles;
        alloc(0, queue, 0);
        alloc(1, queue, 1);
        decode(0, 0);
        decode(1, 0);
        while (writes.size() < 2) @(posedge clk);
        wait_cycles(5);

        // first B response at the next edge, the second gap cycles later
        @(negedge clk);
        first_done = cycle;
        done_from = cycle;
        done_spacing = gap;
        wait_cycles(gap + 2 * times[t] + 2 * limit);
        msi_cycle = -1;
        foreach (writes[i]) if (writes[i].len == 4 && msi_cycle < 0) msi_cycle = writes[i].cycle;

        // a second msi is allowed when the second entry missed the first one
        if (msi_writes(
                queue
            ) < 1 || msi_writes(
                queue
            ) > 2 || msi_cycle < first_done + times[t] ||
                msi_cycle > first_done + times[t] + limit) begin
          $error("COAL.time %0d, entries %0d cycles apart: %0d msi, first at %0d cycles", times[t],
                 gap, msi_writes(queue), msi_cycle < 0 ? -1 : msi_cycle - first_done);
          errors++;
        end else if (writes[2].data[31:0] != 32'hD000_0000 + queue) begin
          $error("msi data 0x%h", writes[2].data[31:0]);
          errors++;
        end
        if (msi_cycle - first_done - times[t] > worst) worst = msi_cycle - first_done - times[t];
      end
    end
    $display("msi at most %0d cycles after COAL.time", worst);
  endtask

  string name;

  initial begin
    errors = 0;
    collisions = 0;
    cfg_q_size = '0;
    cfg_q_cq_base = '0;
    cfg_q_cq_head = '0;
    cfg_q_msi_addr = '0;
    cfg_q_msi_data = '0;
    cfg_q_coal = '0;
    if (!$value$plusargs("case=%s", name)) name = "ring_error";
    case (name)
      "ring_error": case_ring_error();
      "msi_deadline": case_msi_deadline();
      default: $fatal(1, "unknown case %s", name);
    endcase
    $display("%s: %0d cycles", name, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

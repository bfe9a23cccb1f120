module en_tier_formal #(
    parameter integer POOLS       = 2,
    parameter integer PREFETCH    = 4,
    parameter integer SETS        = 2,
    parameter integer SLOTS       = 9,
    parameter integer CMDS        = 2,
    parameter integer BEATS       = 2,
    parameter integer NEED_MAX    = 2,
    parameter integer JOBS        = 4,
    // a set never holds more than NEED_MAX handles here, so this window has room for them all
    parameter integer STORE_DEPTH = PREFETCH + SETS * NEED_MAX
) (
    input logic clk,

    input logic        preg_valid,
    input logic        preg_write,
    input logic [ 3:0] preg_pool,
    input logic [ 5:0] preg_offset,
    input logic [31:0] preg_wdata,

    input logic       pq_change,
    input logic [3:0] pq_pool_in,
    input logic [4:0] pq_need_in,
    input logic       alloc_go,
    input logic       pq_wait,
    input logic [3:0] alloc_job,
    input logic [2:0] alloc_profile,
    input logic       whdl_ready,

    input logic       jrel_valid,
    input logic [3:0] jrel_job,
    input logic       jrel_abort,

    input logic         rd_cmd_ready,
    input logic         rd_dat_valid,
    input logic [511:0] rd_dat_data,
    input logic         rd_dat_err,

    input logic [63:0] watch_in
);

  localparam integer CNT_W = $clog2(STORE_DEPTH + 1);
  localparam integer ADDR_W = $clog2(POOLS * STORE_DEPTH);

  // ownership of the watched handle
  localparam [1:0] G_SW = 2'd0;
  localparam [1:0] G_BLOCK = 2'd1;
  localparam [1:0] G_RET = 2'd2;
  localparam [1:0] G_JOB = 2'd3;

  logic rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // admission side: a pool and a need held for three cycles before an allocation
  logic [ 3:0] pq_pool;
  logic [ 4:0] pq_need;
  logic [ 1:0] pq_age;
  logic        alloc_start;
  logic        alloc_busy;
  logic        pq_ok;
  logic [17:0] pq_avail;
  logic        pq_serve;
  logic        pq_live;
  logic [31:0] pq_bufsize;
  logic        alloc_ask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pq_pool <= 4'd0;
      pq_need <= 5'd1;
      pq_age  <= 2'd0;
    end else if (pq_change && !alloc_busy && !alloc_start) begin
      pq_pool <= pq_pool_in;
      pq_need <= pq_need_in;
      pq_age  <= 2'd0;
    end else if (pq_age != 2'd3) begin
      pq_age <= pq_age + 2'd1;
    end
  end

  // the admission starts the allocation in the cycle after it sees pq_serve
  assign alloc_ask = alloc_go && pq_serve && (pq_age == 2'd3) && !alloc_busy && !pq_change && !alloc_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_start <= 1'b0;
    else alloc_start <= alloc_ask;
  end

  // register requests one at a time
  logic preg_open;
  logic preg_done;
  logic [31:0] preg_rdata;
  logic preg_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) preg_open <= 1'b0;
    else if (preg_valid) preg_open <= 1'b1;
    else if (preg_done) preg_open <= 1'b0;
  end

  // refill reads with credits, answered in order
  logic        rd_cmd_valid;
  logic [63:0] rd_cmd_addr;
  logic [23:0] rd_cmd_len;
  logic [ 3:0] rd_cmd_job;
  logic        rd_cmd_tagged;
  logic        rd_cmd_eop;
  logic        rd_credit;
  logic [ 2:0] rd_open;
  logic [ 2:0] rd_credits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open    <= 3'd0;
      rd_credits <= 3'(BEATS);
    end else begin
      rd_open    <= rd_open + {2'd0, rd_cmd_valid && rd_cmd_ready} - {2'd0, rd_dat_valid};
      rd_credits <= rd_credits - {2'd0, rd_dat_valid} + {2'd0, rd_credit};
    end
  end

  logic        whdl_valid;
  logic [63:0] whdl_handle;
  logic        whdl_last;
  logic [ 7:0] pool_prof_busy;

  en_tier_pool #(
      .POOLS      (POOLS),
      .STORE_DEPTH(STORE_DEPTH),
      .PREFETCH   (PREFETCH),
      .SETS       (SETS),
      .SLOTS      (SLOTS),
      .CMDS       (CMDS),
      .BEATS      (BEATS)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .preg_valid    (preg_valid),
      .preg_write    (preg_write),
      .preg_pool     (preg_pool),
      .preg_offset   (preg_offset),
      .preg_wdata    (preg_wdata),
      .preg_done     (preg_done),
      .preg_rdata    (preg_rdata),
      .preg_err      (preg_err),
      .pq_pool       (pq_pool),
      .pq_need       (pq_need),
      .pq_lock       (1'b1),
      .pq_ok         (pq_ok),
      .pq_avail      (pq_avail),
      .pq_serve      (pq_serve),
      .pq_live       (pq_live),
      .pq_wait       (pq_wait),
      .pq_bufsize    (pq_bufsize),
      .alloc_start   (alloc_start),
      .alloc_job     (alloc_job),
      .alloc_profile (alloc_profile),
      .alloc_busy    (alloc_busy),
      .whdl_valid    (whdl_valid),
      .whdl_ready    (whdl_ready),
      .whdl_handle   (whdl_handle),
      .whdl_last     (whdl_last),
      .jrel_valid    (jrel_valid),
      .jrel_job      (jrel_job),
      .jrel_abort    (jrel_abort),
      .pool_prof_busy(pool_prof_busy),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_len    (rd_cmd_len),
      .rd_cmd_job    (rd_cmd_job),
      .rd_cmd_tagged (rd_cmd_tagged),
      .rd_cmd_eop    (rd_cmd_eop),
      .rd_dat_valid  (rd_dat_valid),
      .rd_dat_data   (rd_dat_data),
      .rd_dat_bytes  (7'd64),
      .rd_dat_eop    (1'b1),
      .rd_dat_err    (rd_dat_err),
      .rd_credit     (rd_credit)
  );

  // watched handle, chosen at reset
  logic [63:0] watch;
  logic [ 1:0] g_state;
  logic [ 3:0] g_job;
  logic [ 3:0] alloc_owner;

  always @(posedge clk) begin
    if (!rst_n) watch <= watch_in;
  end

  wire h_refill = u_pool.bw_write && (u_pool.bw_handle == watch);
  wire h_alloc = u_pool.ar_valid_s2 && !u_pool.ar_direct_s2 && (u_pool.ar_handle_s2 == watch);
  wire h_take = u_pool.ar_valid_s2 && u_pool.ar_direct_s2 && (u_pool.ar_handle_s2 == watch);
  // a store read on its way to the register of the second stage
  wire h_reading = u_pool.ar_valid_s1 && !u_pool.ar_direct_s1 && (u_pool.store_rd_data == watch);
  wire h_move = u_pool.mv_wr_valid && (u_pool.ret_rd_data == watch);
  wire h_jrel = u_pool.jr_valid && u_pool.job_live[u_pool.jr_job] && (g_state == G_JOB) && (g_job == u_pool.jr_job);
  wire clear_now = u_pool.u_regs.pr_go && u_pool.u_regs.pr_write && !u_pool.u_regs.pr_fault && (u_pool.u_regs.pr_offset == 6'h1C) &&
                   u_pool.u_regs.pr_wdata[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_state     <= G_SW;
      g_job       <= 4'd0;
      alloc_owner <= 4'd0;
    end else begin
      if (alloc_start) alloc_owner <= alloc_job;
      if (h_refill) begin
        g_state <= G_BLOCK;
      end else if (h_alloc || h_take) begin
        g_state <= G_JOB;
        g_job   <= alloc_owner;
      end else if (h_jrel) begin
        g_state <= u_pool.jr_abort ? G_RET : G_SW;
      end else if (h_move) begin
        g_state <= G_BLOCK;
      end else if (clear_now && (g_state == G_BLOCK) && (count_store_in(
              u_pool.u_regs.pr_index
          ) != 0)) begin
        g_state <= G_SW;
      end
    end
  end

  // store address of entry i of a pool's window, counted from its head
  function automatic logic [ADDR_W-1:0] window_word(input integer p, input logic [ADDR_W-1:0] head,
                                                    input integer i);
    logic [ADDR_W:0] word;
    word = {1'b0, head} + (ADDR_W + 1)'(i);
    if (word >= (ADDR_W + 1)'((p + 1) * STORE_DEPTH)) word = word - (ADDR_W + 1)'(STORE_DEPTH);
    return word[ADDR_W-1:0];
  endfunction

  // where the watched handle is
  function automatic integer count_store_in(input logic p);
    integer n;
    n = 0;
    for (integer i = 0; i < STORE_DEPTH; i++) begin
      if ((p == 1'b0) && (i < u_pool.u_regs.g_pool[0].stored) &&
          (u_pool.u_store.g_flop.ram_mem[window_word(
              0, u_pool.u_regs.g_pool[0].head, i
          )] == watch))
        n = n + 1;
      if ((p == 1'b1) && (i < u_pool.u_regs.g_pool[1].stored) &&
          (u_pool.u_store.g_flop.ram_mem[window_word(
              1, u_pool.u_regs.g_pool[1].head, i
          )] == watch))
        n = n + 1;
    end
    return n;
  endfunction

  integer in_store;
  integer in_wait;
  integer in_job;
  integer written  [SETS];

  // return store word of a set at an offset from its first waiting slot
  function automatic integer slot_word(input integer s, input integer offset);
    integer slot;
    slot = integer'(u_pool.set_lo[s]) + offset;
    if (slot >= SLOTS) slot = slot - SLOTS;
    return s * SLOTS + slot;
  endfunction

  // slots of the job being allocated that already hold its handle
  always @(*) begin
    for (integer s = 0; s < SETS; s++) begin
      if (u_pool.al_active && (u_pool.al_base == 6'(s * SLOTS))) begin
        written[s] = u_pool.al_issued - u_pool.ar_valid_s1 - u_pool.ar_valid_s2;
      end else begin
        written[s] = u_pool.set_live[s];
      end
    end
  end

  // waiting slots, then the live job's slots, of which those that the allocation has claimed
  // from the waiting handles and not yet read still count as waiting
  always @(*) begin
    in_store = count_store_in(1'b0) + count_store_in(1'b1);
    in_wait  = 0;
    in_job   = 0;
    for (integer s = 0; s < SETS; s++) begin
      for (integer i = 0; i < NEED_MAX; i++) begin
        if ((i < u_pool.set_wait[s]) && (u_pool.u_return.g_flop.ram_mem[slot_word(s, i)] == watch))
          in_wait = in_wait + 1;
        if ((i < u_pool.set_live[s]) && (i >= written[s]) && (i < u_pool.al_direct) &&
            (u_pool.u_return.g_flop.ram_mem[slot_word(
                s, i+integer'(u_pool.set_wait[s])
            )] == watch))
          in_wait = in_wait + 1;
        if ((g_state == G_JOB) && (s == u_pool.job_set[g_job]) && (i < u_pool.set_live[s]) &&
            (i < written[s]) &&
            (u_pool.u_return.g_flop.ram_mem[slot_word(
                s, i+integer'(u_pool.set_wait[s])
            )] == watch))
          in_job = in_job + 1;
      end
    end
  end

  wire [7:0] total_block = 8'(in_store) + {7'd0, h_reading} + {7'd0, h_alloc};
  wire [7:0] total_ret = 8'(in_wait) + {7'd0, h_move};

  // environment
  always @(*) begin
    assume (!preg_valid || !preg_open);
    assume (pq_pool_in < 4'(POOLS));
    assume ((pq_need_in >= 5'd1) && (pq_need_in <= 5'(NEED_MAX)));
    assume (!alloc_start || ((alloc_job < 4'(JOBS)) && !u_pool.job_live[alloc_job]));
    assume (!jrel_valid || u_pool.job_live[jrel_job]);
    assume (!rd_dat_valid || ((rd_open != 3'd0) && (rd_credits != 3'd0)));
    // software places a handle in a ring only while it owns it
    assume (!h_refill || (g_state == G_SW));
  end

`ifndef CONS
  // properties
  always @(*) begin
    if (rst_n) begin
      // a free buffer leaves the store only into one job
      a_alloc_free : assert (!h_alloc || (g_state == G_BLOCK));
      // a waiting buffer goes straight to a job only after an abort
      a_take_returned : assert (!h_take || (g_state == G_RET));
      // a move back to the store carries a returned buffer
      a_move_returned : assert (!h_move || (g_state == G_RET));
      // software's buffers are nowhere in the block
      a_sw_absent : assert ((g_state != G_SW) || ((total_block == 8'd0) && (total_ret == 8'd0)));
      // a free buffer is in its store exactly once
      a_block_once :
      assert ((g_state != G_BLOCK) || ((total_block == 8'd1) && (total_ret == 8'd0)));
      // an aborted job's buffer waits exactly once to go back
      a_return_once : assert ((g_state != G_RET) || ((total_ret == 8'd1) && (total_block == 8'd0)));
      // a held buffer is recorded for its job only
      a_job_once :
      assert ((g_state != G_JOB) ||
                           ((in_job == 1) && u_pool.job_live[g_job] && (total_block == 8'd0) && (total_ret == 8'd0)));
    end
  end
`endif

  // helper invariants for induction
  localparam integer TAGS = CMDS;
  localparam integer TAG_PW = (TAGS > 1) ? $clog2(TAGS) : 1;
  localparam integer BEAT_PW = (BEATS > 1) ? $clog2(BEATS) : 1;

  integer in_jobs;
  integer pending     [POOLS];
  integer waiting     [POOLS];
  integer reading     [POOLS];
  integer in_flight   [POOLS];
  integer tag_word;
  integer tag_slot;
  logic   set_owned   [SETS];

  always @(*) begin
    in_jobs = 0;
    for (integer s = 0; s < SETS; s++) begin
      for (integer i = 0; i < NEED_MAX; i++) begin
        if ((i < u_pool.set_live[s]) && (i < written[s]) &&
            (u_pool.u_return.g_flop.ram_mem[slot_word(
                s, i+integer'(u_pool.set_wait[s])
            )] == watch))
          in_jobs = in_jobs + 1;
      end
    end
    for (integer s = 0; s < SETS; s++) begin
      set_owned[s] = 1'b0;
      for (integer j = 0; j < JOBS; j++) begin
        if (u_pool.job_live[j] && (integer'(u_pool.job_set[j]) == s)) set_owned[s] = 1'b1;
      end
    end
    for (integer p = 0; p < POOLS; p++) begin
      pending[p] = 0;
      reading[p] = 0;
      in_flight[p] = 0;
      waiting[p] = 0;
      for (integer s = 0; s < SETS; s++) begin
        if (integer'(u_pool.set_pool[s]) == p) waiting[p] = waiting[p] + integer'(u_pool.set_wait[s]);
      end
      if (u_pool.al_active && (integer'(u_pool.al_pool) == p) && (u_pool.al_issued < u_pool.al_direct))
        waiting[p] = waiting[p] + integer'(u_pool.al_direct) - integer'(u_pool.al_issued);
      for (integer i = 0; i < TAGS; i++) begin
        tag_slot = integer'(u_pool.u_refill.u_tags.fifo_rd_ptr) + i;
        if (tag_slot >= TAGS) tag_slot = tag_slot - TAGS;
        tag_word = integer'(u_pool.u_refill.u_tags.g_flop.fifo_mem[tag_slot]);
        if ((i < integer'(u_pool.u_refill.u_tags.fifo_count)) && ((tag_word / 16) == p))
          pending[p] = pending[p] + (tag_word % 16);
        tag_slot = integer'(u_pool.u_refill.u_arrive.fifo_rd_ptr) + i;
        if (tag_slot >= TAGS) tag_slot = tag_slot - TAGS;
        tag_word = integer'(u_pool.u_refill.u_arrive.g_flop.fifo_mem[tag_slot]);
        if ((i < integer'(u_pool.u_refill.u_arrive.fifo_count)) && ((tag_word / 16) == p)) begin
          reading[p] = reading[p] + (tag_word % 16);
          in_flight[p] = in_flight[p] + 1;
        end
      end
      if (u_pool.u_refill.tag_valid && (integer'(u_pool.tag_pool) == p))
        pending[p] = pending[p] - integer'(u_pool.u_refill.bw_lane);
      if (u_pool.mv_wr_valid && (integer'(u_pool.mv_wr_pool) == p)) pending[p] = pending[p] + 1;
    end
  end

  wire [CNT_W-1:0] al_stored = (u_pool.al_pool == 1'b0) ? u_pool.u_regs.g_pool[0].stored :
                                u_pool.u_regs.g_pool[1].stored;
  wire [4:0] al_set_lo = u_pool.set_lo[u_pool.job_set[u_pool.al_job]];
  wire [4:0] al_set_wait = u_pool.set_wait[u_pool.job_set[u_pool.al_job]];
  wire [5:0] al_slot_sum = {1'b0, al_set_lo} + {1'b0, al_set_wait} + {1'b0, u_pool.al_issued};
  wire [4:0] al_slot_want = (al_slot_sum >= 6'(SLOTS)) ? 5'(al_slot_sum - 6'(SLOTS)) : al_slot_sum[4:0];
  wire [4:0] al_reads_left = u_pool.al_count -
                             ((u_pool.al_issued > u_pool.al_direct) ? u_pool.al_issued : u_pool.al_direct);

  // fifo pointers, for both proofs
  always @(*) begin
    if (rst_n) begin
      a_h_tags : assert ((u_pool.u_refill.u_tags.fifo_count <= 2'(TAGS)) &&
                         (u_pool.u_refill.u_tags.fifo_wr_ptr ==
                          TAG_PW'(u_pool.u_refill.u_tags.fifo_rd_ptr + u_pool.u_refill.u_tags.fifo_count)));
      a_h_beats : assert ((u_pool.u_refill.u_beats.fifo_count <= 2'(BEATS)) &&
                          (u_pool.u_refill.u_beats.fifo_wr_ptr ==
                           BEAT_PW'(u_pool.u_refill.u_beats.fifo_rd_ptr + u_pool.u_refill.u_beats.fifo_count)));
    end
  end

`ifdef CONS
  // CONS and the reads in flight, proved without the ownership of the watched handle
  always @(*) begin
    if (rst_n) begin
      // CONS trails the read pointer by exactly the entries whose beats have not arrived, and a
      // pool's count of reads in flight matches the reads not yet answered
      a_cons_p0 : assert (((u_pool.u_regs.g_pool[0].next - u_pool.u_regs.g_pool[0].cons) &
                           u_pool.u_regs.g_pool[0].mask) == (16'(reading[0]) & u_pool.u_regs.g_pool[0].mask));
      a_cons_p1 : assert (((u_pool.u_regs.g_pool[1].next - u_pool.u_regs.g_pool[1].cons) &
                           u_pool.u_regs.g_pool[1].mask) == (16'(reading[1]) & u_pool.u_regs.g_pool[1].mask));
      a_reads_p0 : assert (integer'(u_pool.u_regs.g_pool[0].reads) == in_flight[0]);
      a_reads_p1 : assert (integer'(u_pool.u_regs.g_pool[1].reads) == in_flight[1]);
      // buffered beats and the memory's credits add up
      a_h_credits : assert (integer'(rd_credits) + integer'(u_pool.u_refill.u_beats.fifo_count) +
                            integer'(u_pool.u_refill.rd_credit) == BEATS);
      // every read that the memory can answer is still in the arrival fifo, and the tag fifo
      // holds those reads and the beats still buffered
      a_h_arrive_tags : assert (integer'(u_pool.u_refill.u_tags.fifo_count) ==
                                integer'(u_pool.u_refill.u_arrive.fifo_count) +
                                integer'(u_pool.u_refill.u_beats.fifo_count));
      a_h_arrive : assert ((u_pool.u_refill.u_arrive.fifo_count <= 4'(TAGS)) &&
                           (u_pool.u_refill.u_arrive.fifo_wr_ptr ==
                            TAG_PW'(u_pool.u_refill.u_arrive.fifo_rd_ptr + u_pool.u_refill.u_arrive.fifo_count)));
      a_h_arrive_count : assert (integer'(u_pool.u_refill.u_arrive.fifo_count) ==
                              integer'(rd_open) + integer'(u_pool.u_refill.cmd_count) +
                              integer'(u_pool.u_refill.ad_valid_s1) + integer'(u_pool.u_refill.ad_valid_s2) +
                              integer'(u_pool.u_refill.ad_valid_s3));
    end
  end
`else
  always @(*) begin
    if (rst_n) begin
      // watched handle in no job but its owner
      a_h_jobs : assert (in_jobs == ((g_state == G_JOB) ? 1 : 0));
      a_h_owner : assert ((g_state != G_JOB) || (g_job < 4'(JOBS)));
      a_h_need : assert ((pq_need >= 5'd1) && (pq_need <= 5'(NEED_MAX)) && (pq_pool < 4'(POOLS)));

      // pool counts
      for (integer p = 0; p < POOLS; p++) begin
        assert (integer'(u_pool.pool_ret_all[p*10+:10]) == waiting[p]);
        assert ((integer'(u_pool.pool_fill_all[p*CNT_W+:CNT_W]) ==
                            integer'(u_pool.pool_stored_all[p*CNT_W+:CNT_W]) + pending[p]) &&
                           (integer'(u_pool.pool_fill_all[p*CNT_W+:CNT_W]) <= STORE_DEPTH));
        assert ((integer'(u_pool.pool_head_all[p*ADDR_W+:ADDR_W]) >= p * STORE_DEPTH) &&
                (integer'(u_pool.pool_head_all[p*ADDR_W+:ADDR_W]) < (p + 1) * STORE_DEPTH) &&
                (u_pool.pool_tail_all[p*ADDR_W+:ADDR_W] == window_word(
                    p,
                    u_pool.pool_head_all[p*ADDR_W+:ADDR_W],
                    integer'(u_pool.pool_stored_all[p*CNT_W+:CNT_W])
                )));
      end

      // tag fifo and lanes
      for (integer i = 0; i < TAGS; i++) begin
        assert ((i >= integer'(u_pool.u_refill.u_tags.fifo_count)) ||
            ((u_pool.u_refill.u_tags.g_flop.fifo_mem[TAG_PW'(u_pool.u_refill.u_tags.fifo_rd_ptr + i)][3:0] >= 4'd1) &&
             (u_pool.u_refill.u_tags.g_flop.fifo_mem[TAG_PW'(u_pool.u_refill.u_tags.fifo_rd_ptr + i)][3:0] <= 4'd8)));
      end
      a_h_lane : assert ((u_pool.u_refill.bw_lane == 3'd0) ||
                         (u_pool.u_refill.tag_valid && u_pool.u_refill.beat_valid &&
                          !u_pool.u_refill.beat_data[512] &&
                          ({1'b0, u_pool.u_refill.bw_lane} < u_pool.tag_entries)));
      a_h_reserve : assert (!((u_pool.u_refill.rf_state == 2'd2) && u_pool.u_refill.rf_want) ||
                            ((u_pool.rf_entries >= 4'd1) && (u_pool.rf_entries <= 4'd8)));

      // jobs and sets
      for (integer j = 0; j < 16; j++) begin
        assert (!u_pool.job_live[j] || (j < JOBS));
        assert (!u_pool.job_live[j] ||
                              ((u_pool.set_live[u_pool.job_set[j]] == u_pool.job_count[j]) &&
                               (u_pool.job_count[j] != 5'd0) &&
                               (u_pool.set_pool[u_pool.job_set[j]] == u_pool.job_pool[j])));
        for (integer k = 0; k < j; k++) begin
          assert (!u_pool.job_live[j] || !u_pool.job_live[k] ||
                                  (u_pool.job_set[j] != u_pool.job_set[k]));
        end
      end
      for (integer s = 0; s < SETS; s++) begin
        assert (({1'b0, u_pool.set_wait[s]} + {1'b0, u_pool.set_live[s]} <= 6'(NEED_MAX)) &&
                               (u_pool.set_lo[s] < 5'(SLOTS)));
        assert ((u_pool.set_live[s] == 5'd0) || set_owned[s]);
      end

      // allocation
      a_h_al_idle : assert (u_pool.al_active || (!u_pool.ar_valid_s1 && !u_pool.ar_valid_s2));
      a_h_al_job : assert (!u_pool.al_active ||
          (u_pool.job_live[u_pool.al_job] && (alloc_owner == u_pool.al_job) &&
           (u_pool.al_base == 6'(u_pool.job_set[u_pool.al_job]) * 6'(SLOTS)) &&
           (u_pool.al_count == u_pool.job_count[u_pool.al_job]) &&
           (u_pool.al_pool == u_pool.job_pool[u_pool.al_job]) &&
           (u_pool.al_pool == pq_pool[0]) &&
           (u_pool.al_issued <= u_pool.al_count) && (u_pool.al_direct <= u_pool.al_count) &&
           (u_pool.al_slot == al_slot_want) &&
           ({3'd0, al_reads_left} <= al_stored)));
      a_h_al_s1 : assert (!u_pool.ar_valid_s1 ||
          ((u_pool.al_issued != 5'd0) &&
           (u_pool.ar_direct_s1 == (u_pool.al_issued - 5'd1 < u_pool.al_direct)) &&
           (u_pool.ar_slot_s1 == ((u_pool.al_slot == 5'd0) ? 5'(SLOTS - 1) : u_pool.al_slot - 5'd1))));
      a_h_al_s2 : assert (!u_pool.ar_valid_s2 ||
          ((u_pool.al_issued > {4'd0, u_pool.ar_valid_s1}) &&
           (u_pool.ar_direct_s2 == (u_pool.al_issued - 5'd1 - {4'd0, u_pool.ar_valid_s1} < u_pool.al_direct)) &&
           (u_pool.ar_slot_s2 == ((u_pool.ar_valid_s1 ? u_pool.ar_slot_s1 : u_pool.al_slot) == 5'd0 ?
                                  5'(SLOTS - 1) :
                                  (u_pool.ar_valid_s1 ? u_pool.ar_slot_s1 : u_pool.al_slot) - 5'd1))));

      // mover
      a_h_mover : assert (!u_pool.mv_active ||
          (!u_pool.al_active && (u_pool.mv_pool == u_pool.set_pool[u_pool.mv_set]) &&
           (u_pool.mv_base == 6'(u_pool.mv_set) * 6'(SLOTS))));
    end
  end

`endif

  // reachability of the cases above
  always @(posedge clk) begin
    if (rst_n) begin
      c_alloc : cover (h_alloc);
      c_return : cover (g_state == G_RET);
      c_release : cover (h_jrel && !u_pool.jr_abort);
      c_move : cover (h_move);
      c_take : cover (h_take);
    end
  end

endmodule

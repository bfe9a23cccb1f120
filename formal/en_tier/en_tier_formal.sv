module en_tier_formal #(
    parameter integer POOLS       = 2,
    parameter integer STORE_DEPTH = 4,
    parameter integer SETS        = 2,
    parameter integer SLOTS       = 20,
    parameter integer CMDS        = 2,
    parameter integer BEATS       = 2,
    parameter integer NEED_MAX    = 3,
    parameter integer JOBS        = 4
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

  localparam integer STORE_AW = $clog2(STORE_DEPTH);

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
  logic        pq_stuck;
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
      .pq_stuck      (pq_stuck),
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
  wire h_alloc = u_pool.ar_valid_s1 && !u_pool.ar_direct_s1 && (u_pool.store_rd_data == watch);
  wire h_take = u_pool.ar_valid_s1 && u_pool.ar_direct_s1 && (u_pool.ret_rd_data == watch);
  wire h_move = u_pool.mv_wr_valid && (u_pool.ret_rd_data == watch);
  wire h_jrel = u_pool.jr_valid && u_pool.job_live[u_pool.jr_job] && (g_state == G_JOB) && (g_job == u_pool.jr_job);
  wire clear_now = u_pool.pr_go && u_pool.pr_write && !u_pool.pr_fault && (u_pool.pr_offset == 6'h1C) &&
                   u_pool.pr_wdata[1];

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
              u_pool.pr_index
          ) != 0)) begin
        g_state <= G_SW;
      end
    end
  end

  // where the watched handle is
  function automatic integer count_store_in(input logic p);
    integer n;
    n = 0;
    for (integer i = 0; i < STORE_DEPTH; i++) begin
      if ((p == 1'b0) && (i < u_pool.g_pool[0].stored) &&
          (u_pool.u_store.g_flop.ram_mem[{1'b0, STORE_AW'(u_pool.g_pool[0].head + STORE_AW'(i))}] == watch))
        n = n + 1;
      if ((p == 1'b1) && (i < u_pool.g_pool[1].stored) &&
          (u_pool.u_store.g_flop.ram_mem[{1'b1, STORE_AW'(u_pool.g_pool[1].head + STORE_AW'(i))}] == watch))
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
        written[s] = u_pool.al_issued - u_pool.ar_valid_s1;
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

  wire [2:0] total_block = 3'(in_store) + {2'd0, h_alloc};
  wire [2:0] total_ret = 3'(in_wait) + {2'd0, h_move};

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
      a_sw_absent : assert ((g_state != G_SW) || ((total_block == 3'd0) && (total_ret == 3'd0)));
      // a free buffer is in its store exactly once
      a_block_once :
      assert ((g_state != G_BLOCK) || ((total_block == 3'd1) && (total_ret == 3'd0)));
      // an aborted job's buffer waits exactly once to go back
      a_return_once : assert ((g_state != G_RET) || ((total_ret == 3'd1) && (total_block == 3'd0)));
      // a held buffer is recorded for its job only
      a_job_once :
      assert ((g_state != G_JOB) ||
                           ((in_job == 1) && u_pool.job_live[g_job] && (total_block == 3'd0) && (total_ret == 3'd0)));
    end
  end

  // reachability of the cases above
  always @(posedge clk) begin
    if (rst_n) begin
      c_alloc : cover (h_alloc);
      c_return : cover (g_state == G_RET);
      c_move : cover (h_move);
      c_take : cover (h_take);
    end
  end

endmodule

module en_tier_pool_chk #(
    parameter int POOLS       = 16,
    parameter int STORE_DEPTH = 384,
    parameter int PREFETCH    = 64,
    parameter int SETS        = 16,
    parameter int JOBS        = 16,
    parameter int PIDX_W      = 4,
    parameter int SET_W       = 4,
    parameter int ADDR_W      = 13,
    parameter int CNT_W       = 9,
    parameter int RET_AW      = 9
) (
    input logic clk,
    input logic rst_n,

    input logic [POOLS*CNT_W-1:0] pool_fill_all,
    input logic [POOLS*CNT_W-1:0] pool_stored_all,
    input logic [POOLS*ADDR_W-1:0] pool_head_all,
    input logic [POOLS*ADDR_W-1:0] pool_tail_all,
    input logic [POOLS*10-1:0] pool_ret_all,
    input logic [POOLS*10-1:0] pool_held_all,
    input logic [    JOBS-1:0] job_live,
    input logic [   SET_W-1:0] job_set        [JOBS],
    input logic [  PIDX_W-1:0] job_pool       [JOBS],
    input logic [         4:0] job_count      [JOBS],
    input logic [  PIDX_W-1:0] set_pool       [SETS],
    input logic [         4:0] set_wait       [SETS],
    input logic [         4:0] set_live       [SETS],
    input logic [         4:0] set_lo         [SETS],

    input logic              rf_reserve,
    input logic [PIDX_W-1:0] rf_pool,
    input logic [       3:0] rf_entries,
    input logic              bw_write,
    input logic [      63:0] bw_handle,
    input logic              bw_drop,
    input logic [       3:0] tag_entries,
    input logic [PIDX_W-1:0] tag_pool,
    input logic              ar_valid,
    input logic              ar_store,
    input logic              ar_return,
    input logic              ar_valid_s1,
    input logic              ar_direct_s1,
    input logic              ar_valid_s2,
    input logic              ar_direct_s2,
    input logic [      63:0] ar_handle_s2,
    input logic              al_active,
    input logic [       4:0] al_direct,
    input logic [       4:0] al_issued,
    input logic [       4:0] al_count,
    input logic [       4:0] al_slot,
    input logic [RET_AW-1:0] al_base,
    input logic [       4:0] ar_slot_s1,
    input logic [PIDX_W-1:0] al_pool,
    input logic              mv_active,
    input logic [ SET_W-1:0] mv_set,
    input logic [RET_AW-1:0] mv_base,
    input logic              mv_issue,
    input logic [PIDX_W-1:0] mv_pool,
    input logic              mv_wr_valid,
    input logic [PIDX_W-1:0] mv_wr_pool,
    input logic [      63:0] ret_rd_data,
    input logic              pq_wait,
    input logic              free_any,
    input logic              alloc_start,
    input logic [       3:0] alloc_job,
    input logic [       4:0] pq_need,
    input logic              jrel_valid,
    input logic [       3:0] jrel_job,
    input logic              jr_valid,
    input logic [       3:0] jr_job,
    input logic              jr_abort,
    input logic              jr_live,
    input logic [       3:0] al_job,
    input logic              pr_go,
    input logic              pr_write,
    input logic              pr_fault,
    input logic [       5:0] pr_offset,
    input logic [PIDX_W-1:0] pr_index,
    input logic [      31:0] pr_wdata,

    input logic        preg_valid,
    input logic        preg_done,
    input logic        whdl_in_ready,
    input logic        whdl_valid,
    input logic        whdl_ready,
    input logic [63:0] whdl_handle,
    input logic        whdl_last
);

  localparam int SW = -2;
  localparam int BLOCK = -1;
  localparam int RET = -3;
  localparam int SLOTS = 20;
  localparam int REL_LIMIT = 24;
  localparam int SET_WAIT_LIMIT = SETS * SLOTS + 2 * SETS + 8;

  // counters are passed in, so that assertions see their sampled values
  function automatic int count8(logic [POOLS*CNT_W-1:0] all, int p);
    return int'(all[p*CNT_W+:CNT_W]);
  endfunction
  function automatic int count10(logic [POOLS*10-1:0] all, int p);
    return int'(all[p*10+:10]);
  endfunction

  // sums over jobs and sets
  int sum_held[POOLS];
  int sum_ret[POOLS];
  int live_sets;
  int live_jobs;
  bit set_shared;
  bit set_over;
  int returned[POOLS];

  always_comb begin
    for (int p = 0; p < POOLS; p++) begin
      sum_held[p] = 0;
      sum_ret[p]  = 0;
    end
    live_sets  = 0;
    live_jobs  = 0;
    set_shared = 0;
    set_over   = 0;
    for (int p = 0; p < POOLS; p++) returned[p] = 0;
    for (int j = 0; j < JOBS; j++) begin
      if (job_live[j]) begin
        sum_held[job_pool[j]] += int'(job_count[j]);
        live_jobs++;
        if (set_live[job_set[j]] != job_count[j] || set_pool[job_set[j]] != job_pool[j])
          set_shared = 1;
        for (int i = 0; i < j; i++) if (job_live[i] && job_set[i] == job_set[j]) set_shared = 1;
      end
    end
    for (int s = 0; s < SETS; s++) begin
      if (set_live[s] != 0) live_sets++;
      if (int'(set_wait[s]) + int'(set_live[s]) > SLOTS) set_over = 1;
      sum_ret[set_pool[s]] += int'(set_wait[s]);
    end
    if (jr_live && jr_abort) returned[job_pool[jr_job]] = int'(job_count[jr_job]);
    // waiting handles that the allocation has claimed but not yet read
    if (al_active && al_issued < al_direct) sum_ret[al_pool] += int'(al_direct) - int'(al_issued);
  end

  // handshakes
  a_whdl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      whdl_valid && !whdl_ready |=> whdl_valid && $stable(
      {whdl_handle, whdl_last}
  ))
  else $error("en_tier_pool: whdl dropped or changed while stalled");

  a_preg_one :
  assert property (@(posedge clk) disable iff (!rst_n) preg_valid |-> !preg_done)
  else $error("en_tier_pool: pool register request while one is answered");

  // fifo level
  a_whdl_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_s2 |-> whdl_in_ready)
  else $error("en_tier_pool: handle fifo overflow");

  // store accounting
  for (genvar p = 0; p < POOLS; p++) begin : g_pool
    a_fill_range :
    assert property (@(posedge clk) disable iff (!rst_n) count8(
        pool_stored_all, p
    ) <= count8(
        pool_fill_all, p
    ) && count8(
        pool_fill_all, p
    ) <= STORE_DEPTH)
    else
      $error(
          "en_tier_pool: pool %0d stored %0d fill %0d",
          p,
          count8(
              pool_stored_all, p
          ),
          count8(
              pool_fill_all, p
          )
      );

    a_held_sum :
    assert property (@(posedge clk) disable iff (!rst_n) count10(pool_held_all, p) == sum_held[p])
    else
      $error(
          "en_tier_pool: pool %0d held %0d, jobs hold %0d",
          p,
          count10(
              pool_held_all, p
          ),
          sum_held[p]
      );

    a_ret_sum :
    assert property (@(posedge clk) disable iff (!rst_n) count10(pool_ret_all, p) == sum_ret[p])
    else
      $error(
          "en_tier_pool: pool %0d returns %0d, sets hold %0d",
          p,
          count10(
              pool_ret_all, p
          ),
          sum_ret[p]
      );
  end

  a_sets_match :
  assert property (@(posedge clk) disable iff (!rst_n) live_sets == live_jobs && !set_shared)
  else $error("en_tier_pool: %0d live sets for %0d live jobs", live_sets, live_jobs);

  a_set_slots :
  assert property (@(posedge clk) disable iff (!rst_n) !set_over)
  else $error("en_tier_pool: a set holds more than %0d handles", SLOTS);

  // refill may raise fill + ret to the prefetch depth at most, and returns add to it only
  for (genvar p = 0; p < POOLS; p++) begin : g_room
    int room_now;
    int window_now;
    assign room_now = count8(pool_fill_all, p) + count10(pool_ret_all, p);
    // handles of the pool in the block, counting those that an allocation has not yet read once
    assign window_now = room_now + count10(pool_held_all, p) -
        ((al_active && al_pool == p) ? int'(al_count) - int'(al_issued) : 0);
    a_refill_room :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> room_now <= (($past(
        room_now
    ) > PREFETCH) ? $past(
        room_now
    ) : PREFETCH) + $past(
        returned[p]
    ))
    else $error("en_tier_pool: pool %0d fill + ret rose to %0d beyond the returns", p, room_now);

    // every waiting return has room in the window
    a_window :
    assert property (@(posedge clk) disable iff (!rst_n) window_now <= STORE_DEPTH)
    else $error("en_tier_pool: pool %0d has %0d handles for a window of %0d", p, window_now,
                STORE_DEPTH);

    a_return_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        count10(pool_ret_all, p) != 0 |-> count8(pool_fill_all, p) < STORE_DEPTH)
    else $error("en_tier_pool: pool %0d has waiting returns and a full window", p);
  end

  // an admission that finds no free set gets one from the mover in bounded time
  int set_wait_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_wait_cycles <= 0;
    else if (pq_wait && !free_any && !alloc_start) set_wait_cycles <= set_wait_cycles + 1;
    else set_wait_cycles <= 0;
  end

  a_set_wait :
  assert property (@(posedge clk) disable iff (!rst_n) set_wait_cycles <= SET_WAIT_LIMIT)
  else $error("en_tier_pool: an admission waited %0d cycles for a return set", set_wait_cycles);

  a_move_source :
  assert property (@(posedge clk) disable iff (!rst_n) mv_issue |-> count10(
      pool_ret_all, mv_pool
  ) != 0 && count8(
      pool_fill_all, mv_pool
  ) < STORE_DEPTH)
  else $error("en_tier_pool: move without a waiting return or room");

  a_alloc_source :
  assert property (@(posedge clk) disable iff (!rst_n) ar_store |-> count8(
      pool_stored_all, al_pool
  ) != 0)
  else $error("en_tier_pool: allocation from an empty store");

  a_take_source :
  assert property (@(posedge clk) disable iff (!rst_n) ar_return |-> count10(
      pool_ret_all, al_pool
  ) != 0)
  else $error("en_tier_pool: allocation from a set without waiting returns");

  // store ring and fill count, where fill also counts reserved entries not yet written
  int reserved[POOLS];
  logic [POOLS-1:0] bad_fill_q;

  for (genvar p = 0; p < POOLS; p++) begin : g_ring
    int head_index;
    int tail_index;
    assign head_index = int'(pool_head_all[p*ADDR_W+:ADDR_W]) - p * STORE_DEPTH;
    assign tail_index = int'(pool_tail_all[p*ADDR_W+:ADDR_W]) - p * STORE_DEPTH;
    a_store_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_index >= 0 && head_index < STORE_DEPTH && tail_index >= 0 &&
        tail_index < STORE_DEPTH &&
        tail_index == (head_index + count8(pool_stored_all, p)) % STORE_DEPTH)
    else
      $error(
          "en_tier_pool: pool %0d window pointers %0d and %0d differ from its count %0d",
          p,
          head_index,
          tail_index,
          count8(
              pool_stored_all, p
          )
      );
  end

  a_fill_sum :
  assert property (@(posedge clk) disable iff (!rst_n) bad_fill_q == '0)
  else
    $error(
        "en_tier_pool: fill of pools 0x%h differs from stored plus reserved entries", bad_fill_q
    );

  // allocation and mover state against the job and set records
  int al_slot_want;
  int al_reads_left;

  always_comb begin
    al_slot_want = int'(set_lo[job_set[al_job]]) + int'(set_wait[job_set[al_job]]) + int'(al_issued);
    if (al_slot_want >= SLOTS) al_slot_want -= SLOTS;
    al_reads_left = int'(al_count) - ((al_issued > al_direct) ? int'(al_issued) : int'(al_direct));
  end

  a_alloc_state :
  assert property (@(posedge clk) disable iff (!rst_n) al_active |->
      job_live[al_job] && al_count == job_count[al_job] && al_pool == job_pool[al_job] &&
      int'(al_base) == int'(job_set[al_job]) * SLOTS && al_issued <= al_count &&
      al_direct <= al_count && int'(al_slot) == al_slot_want &&
      al_reads_left <= count8(pool_stored_all, al_pool))
  else $error("en_tier_pool: allocation state differs from the records of job %0d", al_job);

  a_alloc_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_s1 |->
      al_active && al_issued != 0 && ar_direct_s1 == (al_issued - 5'd1 < al_direct) &&
      int'(ar_slot_s1) == ((al_slot == 0) ? SLOTS - 1 : int'(al_slot) - 1))
  else $error("en_tier_pool: handle read does not match the allocation");

  a_alloc_read_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid_s2 |->
      al_active && int'(al_issued) > int'(ar_valid_s1) &&
      ar_direct_s2 == (int'(al_issued) - 1 - int'(ar_valid_s1) < int'(al_direct)))
  else $error("en_tier_pool: registered handle does not match the allocation");

  a_mover_state :
  assert property (@(posedge clk) disable iff (!rst_n) mv_active |->
      !al_active && mv_pool == set_pool[mv_set] && int'(mv_base) == int'(mv_set) * SLOTS)
  else $error("en_tier_pool: mover state differs from set %0d", mv_set);

  logic set_lo_ok;

  always_comb begin
    set_lo_ok = 1'b1;
    for (int s = 0; s < SETS; s++) if (set_lo[s] >= SLOTS) set_lo_ok = 1'b0;
  end

  a_set_range :
  assert property (@(posedge clk) disable iff (!rst_n) set_lo_ok)
  else $error("en_tier_pool: a set's first slot is out of range");

  // waiting returns of a taken set go first, store handles after them
  logic took_store;
  logic bad_order_q;

  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_order_q)
  else $error("en_tier_pool: a waiting return taken after a store handle of the same job");

  a_alloc_free_set :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_start |-> !job_live[alloc_job] && pq_need != 0)
  else $error("en_tier_pool: allocation for a live job");

  a_jrel_live :
  assert property (@(posedge clk) disable iff (!rst_n) jrel_valid |-> job_live[jrel_job])
  else $error("en_tier_pool: jrel for job %0d that holds no buffers", jrel_job);

  // every jrel pulse is applied exactly once, after the job's handles are all read
  logic [JOBS-1:0] rel_pending;
  int rel_age[JOBS];
  logic bad_rel_extra_q;
  logic bad_rel_late_q;

  a_jrel_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_rel_extra_q)
  else $error("en_tier_pool: a release applied that jrel never asked for");

  a_jrel_applied :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_rel_late_q)
  else $error("en_tier_pool: a held release was not applied after its allocation ended");

  // buffer ownership over every handle
  int own[longint unsigned];
  int own_pool[longint unsigned];
  int alloc_owner;
  int ghost_block[POOLS];
  int ghost_ret[POOLS];
  int ghost_job[JOBS];

  function automatic int owner_of(longint unsigned h);
    return own.exists(h) ? own[h] : SW;
  endfunction

  // the checks run on the values before each edge and report one cycle later
  logic bad_refill_q;
  logic bad_alloc_q;
  logic bad_move_q;
  logic bad_jrel_q;
  logic [POOLS-1:0] bad_block_q;
  logic [POOLS-1:0] bad_ret_q;

  a_refill_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_refill_q)
  else $error("en_tier_pool: free ring gave a handle that the block owns");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_alloc_q)
  else $error("en_tier_pool: a handle went to a job while not free in the block");

  a_move_returned :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_move_q)
  else $error("en_tier_pool: a handle moved to the store while not returned");

  a_jrel_all :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_jrel_q)
  else $error("en_tier_pool: a job released without exactly its handles");

  a_block_count :
  assert property (@(posedge clk) disable iff (!rst_n) bad_block_q == '0)
  else
    $error("en_tier_pool: free handles of pools 0x%h differ from their store counts", bad_block_q);

  a_ret_count :
  assert property (@(posedge clk) disable iff (!rst_n) bad_ret_q == '0)
  else
    $error(
        "en_tier_pool: returned handles of pools 0x%h differ from their return counts", bad_ret_q
    );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own.delete();
      own_pool.delete();
      alloc_owner = 0;
      for (int p = 0; p < POOLS; p++) begin
        ghost_block[p] = 0;
        ghost_ret[p]   = 0;
      end
      for (int j = 0; j < JOBS; j++) ghost_job[j] = 0;
      rel_pending = '0;
      for (int j = 0; j < JOBS; j++) rel_age[j] = 0;
      bad_rel_extra_q <= 1'b0;
      bad_rel_late_q  <= 1'b0;
      took_store = 1'b0;
      bad_order_q <= 1'b0;
      bad_refill_q <= 1'b0;
      bad_alloc_q  <= 1'b0;
      bad_move_q   <= 1'b0;
      bad_jrel_q   <= 1'b0;
      bad_block_q  <= '0;
      bad_ret_q    <= '0;
      bad_fill_q   <= '0;
      for (int p = 0; p < POOLS; p++) reserved[p] = 0;
    end else begin
      for (int p = 0; p < POOLS; p++) begin
        bad_fill_q[p] <= count8(pool_fill_all, p) != count8(pool_stored_all, p) + reserved[p] +
            int'(mv_wr_valid && mv_wr_pool == p);
      end
      if (rf_reserve) reserved[rf_pool] += int'(rf_entries);
      if (bw_write) reserved[tag_pool]--;
      if (bw_drop) reserved[tag_pool] -= int'(tag_entries);
      bad_refill_q <= bw_write && owner_of(bw_handle) != SW;
      bad_alloc_q <= ar_valid_s2 && owner_of(ar_handle_s2) != (ar_direct_s2 ? RET : BLOCK);
      bad_move_q <= mv_wr_valid && owner_of(ret_rd_data) != RET;
      bad_jrel_q <= jr_valid && job_live[jr_job] && ghost_job[jr_job] != int'(job_count[jr_job]);
      for (int p = 0; p < POOLS; p++) begin
        bad_block_q[p] <= ghost_block[p] != count8(
            pool_stored_all, p
        ) + int'(ar_valid_s1 && !ar_direct_s1 && al_pool == p) +
            int'(ar_valid_s2 && !ar_direct_s2 && al_pool == p);
        bad_ret_q[p] <= ghost_ret[p] != count10(
            pool_ret_all, p
        ) + int'(mv_wr_valid && mv_wr_pool == p) +
            int'(ar_valid_s1 && ar_direct_s1 && al_pool == p) +
            int'(ar_valid_s2 && ar_direct_s2 && al_pool == p);
      end

      bad_order_q <= ar_return && took_store;
      if (alloc_start) took_store = 1'b0;
      if (ar_store) took_store = 1'b1;

      bad_rel_extra_q <= jr_live && !rel_pending[jr_job] && !(jrel_valid && jrel_job == jr_job);
      if (jrel_valid) begin
        rel_pending[jrel_job] = 1'b1;
        rel_age[jrel_job] = 0;
      end
      if (jr_live) rel_pending[jr_job] = 1'b0;
      bad_rel_late_q <= 1'b0;
      for (int j = 0; j < JOBS; j++) begin
        if (rel_pending[j] && !(al_active && al_job == j)) rel_age[j]++;
        else rel_age[j] = 0;
        if (rel_age[j] > REL_LIMIT) bad_rel_late_q <= 1'b1;
      end

      if (alloc_start) alloc_owner = alloc_job;
      if (jr_valid && job_live[jr_job]) begin
        foreach (own[h]) begin
          if (own[h] == int'(jr_job)) begin
            own[h] = jr_abort ? RET : SW;
            if (jr_abort) ghost_ret[own_pool[h]]++;
          end
        end
        ghost_job[jr_job] = 0;
      end
      if (pr_go && pr_write && !pr_fault && pr_offset == 6'h1C && pr_wdata[1]) begin
        foreach (own[h]) begin
          if (own[h] == BLOCK && own_pool[h] == int'(pr_index)) own[h] = SW;
        end
        ghost_block[pr_index] = 0;
      end
      if (bw_write) begin
        own[bw_handle] = BLOCK;
        own_pool[bw_handle] = int'(tag_pool);
        ghost_block[tag_pool]++;
      end
      if (ar_valid_s2) begin
        own[ar_handle_s2] = alloc_owner;
        if (ar_direct_s2) ghost_ret[own_pool[ar_handle_s2]]--;
        else ghost_block[own_pool[ar_handle_s2]]--;
        ghost_job[alloc_owner]++;
      end
      if (mv_wr_valid) begin
        own[ret_rd_data] = BLOCK;
        ghost_ret[own_pool[ret_rd_data]]--;
        ghost_block[own_pool[ret_rd_data]]++;
      end
    end
  end

endmodule

bind en_tier_pool en_tier_pool_chk #(
    .POOLS      (POOLS),
    .STORE_DEPTH(STORE_DEPTH),
    .PREFETCH   (PREFETCH),
    .SETS       (SETS),
    .JOBS       (EN_JOBS),
    .PIDX_W     (PIDX_W),
    .SET_W      (SET_W),
    .ADDR_W     (ADDR_W),
    .CNT_W      (CNT_W),
    .RET_AW     (RET_AW)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pool_fill_all  (pool_fill_all),
    .pool_stored_all(pool_stored_all),
    .pool_head_all  (pool_head_all),
    .pool_tail_all  (pool_tail_all),
    .pool_ret_all   (pool_ret_all),
    .pool_held_all  (u_regs.pool_held_all),
    .job_live       (job_live),
    .job_set        (job_set),
    .job_pool       (job_pool),
    .job_count      (job_count),
    .set_pool       (set_pool),
    .set_wait       (set_wait),
    .set_live       (set_live),
    .set_lo         (set_lo),
    .rf_reserve     (rf_reserve),
    .rf_pool        (rf_pool),
    .rf_entries     (rf_entries),
    .bw_write       (bw_write),
    .bw_handle      (bw_handle),
    .bw_drop        (bw_drop),
    .tag_entries    (tag_entries),
    .tag_pool       (tag_pool),
    .ar_valid       (ar_valid),
    .ar_store       (ar_store),
    .ar_return      (ar_return),
    .ar_valid_s1    (ar_valid_s1),
    .ar_direct_s1   (ar_direct_s1),
    .ar_valid_s2    (ar_valid_s2),
    .ar_direct_s2   (ar_direct_s2),
    .ar_handle_s2   (ar_handle_s2),
    .al_active      (al_active),
    .al_direct      (al_direct),
    .al_issued      (al_issued),
    .al_count       (al_count),
    .al_slot        (al_slot),
    .al_base        (al_base),
    .ar_slot_s1     (ar_slot_s1),
    .al_pool        (al_pool),
    .mv_active      (mv_active),
    .mv_set         (mv_set),
    .mv_base        (mv_base),
    .mv_issue       (mv_issue),
    .mv_pool        (mv_pool),
    .mv_wr_valid    (mv_wr_valid),
    .mv_wr_pool     (mv_wr_pool),
    .ret_rd_data    (ret_rd_data),
    .pq_wait        (pq_wait),
    .free_any       (free_any),
    .alloc_start    (alloc_start),
    .alloc_job      (alloc_job),
    .pq_need        (pq_need),
    .jrel_valid     (jrel_valid),
    .jrel_job       (jrel_job),
    .jr_valid       (jr_valid),
    .jr_job         (jr_job),
    .jr_abort       (jr_abort),
    .jr_live        (jr_live),
    .al_job         (al_job),
    .pr_go          (u_regs.pr_go),
    .pr_write       (u_regs.pr_write),
    .pr_fault       (u_regs.pr_fault),
    .pr_offset      (u_regs.pr_offset),
    .pr_index       (u_regs.pr_index),
    .pr_wdata       (u_regs.pr_wdata),
    .preg_valid     (preg_valid),
    .preg_done      (preg_done),
    .whdl_in_ready  (whdl_in_ready),
    .whdl_valid     (whdl_valid),
    .whdl_ready     (whdl_ready),
    .whdl_handle    (whdl_handle),
    .whdl_last      (whdl_last)
);

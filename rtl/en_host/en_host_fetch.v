module en_host_fetch #(
    parameter integer QUEUES = 64,
    parameter integer SLOTS  = 16
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                 cfg_enable,
    input wire [   QUEUES-1:0] cfg_q_enable,
    input wire [   QUEUES-1:0] cfg_q_drain,
    input wire [ QUEUES*8-1:0] cfg_q_weight,
    input wire [ QUEUES*4-1:0] cfg_q_size,
    input wire [QUEUES*12-1:0] cfg_q_sq_tail,
    input wire [   QUEUES-1:0] cfg_q_reset,

    // queue context
    output wire        ctx_rd_req,
    output wire [ 5:0] ctx_rd_queue,
    input  wire        ctx_rd_grant,
    input  wire [57:0] ctx_sq_base,

    // completion side state
    input wire [QUEUES-1:0] cpl_q_rerr,
    input wire              cpl_cqerr_valid,
    input wire [       5:0] cpl_cqerr_queue,
    input wire [QUEUES-1:0] cpl_q_room,
    input wire [      15:0] cpl_slot_free,

    // status
    output wire [QUEUES*12-1:0] sts_q_sq_head,
    output reg  [   QUEUES-1:0] sts_q_pending,
    output wire [   QUEUES-1:0] sts_q_fetching,

    // job allocation
    output reg         alloc_valid,
    output reg  [ 3:0] alloc_job,
    output reg  [ 5:0] alloc_queue,
    output reg  [11:0] alloc_index,
    output wire        job_start_valid,
    output wire [ 3:0] job_start_job,

    // dma read client 0
    output wire         rd_cmd_valid,
    input  wire         rd_cmd_ready,
    output wire [ 63:0] rd_cmd_addr,
    output wire [ 23:0] rd_cmd_len,
    output wire [  3:0] rd_cmd_job,
    output wire         rd_cmd_tagged,
    output wire         rd_cmd_eop,
    input  wire         rd_dat_valid,
    input  wire [511:0] rd_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // every beat is one whole entry
    input  wire [  6:0] rd_dat_bytes,
    input  wire         rd_dat_eop,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         rd_dat_err,
    output reg          rd_credit,

    // decoded entries
    output reg        dec_valid,
    output reg [ 3:0] dec_job,
    output reg        dec_err,
    output reg        dec_invalid,
    output reg [15:0] dec_cmd_id,
    output reg [31:0] dec_len,

    // admission stream
    output wire        adm_valid,
    input  wire        adm_ready,
    output wire [ 3:0] adm_job,
    output wire [ 5:0] adm_queue,
    output wire [31:0] adm_len,
    output wire [63:0] adm_ctime,
    output wire [ 5:0] adm_policy,
    output wire [63:0] adm_sgl,
    output wire [15:0] adm_sglcnt,
    output wire [63:0] adm_rec,

    // read-path admission stream
    output wire        gadm_valid,
    input  wire        gadm_ready,
    output wire [ 3:0] gadm_job,
    output wire [ 5:0] gadm_queue,
    output wire [ 7:0] gadm_op,
    output wire [63:0] gadm_rec,
    output wire [63:0] gadm_sgl,
    output wire [15:0] gadm_sglcnt,
    output wire [19:0] gadm_erase,
    output wire [63:0] gadm_aux,
    output wire [31:0] gadm_auxlen,

    // profiles held for fetched entries
    output wire [7:0] hprof_busy
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GROUP = 8;
  localparam integer GROUPS = QUEUES / GROUP;
  // cycles from a grant until the state it changed is seen again by the arbiter
  localparam [2:0] GRANT_GAP = 3'd6;
  localparam integer ORDER_W = 22;
  localparam integer SLOT_CNT_W = $clog2(SLOTS + 1);

  integer                  i;
  integer                  b;

  // ring state
  reg     [          11:0] fetch_ptr        [0:QUEUES-1];
  reg     [          11:0] sq_head          [0:QUEUES-1];

  // eligibility
  reg     [    QUEUES-1:0] req_s1;

  // arbiter stage one
  reg     [    GROUPS-1:0] grp_any;
  reg     [    GROUPS-1:0] grp_any_hi;
  reg     [           2:0] grp_first        [0:GROUPS-1];
  reg     [           2:0] grp_first_hi     [0:GROUPS-1];
  reg     [    GROUPS-1:0] grp_any_s2;
  reg     [    GROUPS-1:0] grp_any_hi_s2;
  reg     [           2:0] grp_first_s2     [0:GROUPS-1];
  reg     [           2:0] grp_first_hi_s2  [0:GROUPS-1];
  reg                      cur_req_s2;
  reg     [           7:0] cur_weight_s2;
  reg     [           5:0] ptr_s2;
  reg     [           7:0] count_s2;

  // arbiter stage two
  reg     [           5:0] ptr;
  reg     [           7:0] count;
  reg     [           2:0] gap;
  reg                      grant_valid_s3;
  reg     [           5:0] grant_queue_s3;
  reg                      pick_valid;
  reg                      pick_hold;
  reg                      grant_hold_s3;
  reg                      hold_s4;
  reg     [           5:0] pick_queue;
  reg     [    GROUPS-1:0] hi_vec;
  reg                      hi_found;
  reg                      any_found;
  wire                     can_fetch;

  // commit
  reg                      valid_s4;
  reg     [           5:0] queue_s4;
  reg                      push_s5;
  reg     [          57:0] base_s5;
  reg     [          11:0] head_s5;
  reg     [          11:0] head_s4;
  reg     [          11:0] tail_s4;
  reg     [          11:0] mask_s4;
  reg                      open_s4;
  reg                      slot_ok_s4;
  reg     [           3:0] slot_s4;
  reg                      slot_found;
  reg     [           3:0] slot_pick;
  wire                     ring_stop;
  wire                     commit;
  wire    [          11:0] head_next;

  // command and order fifos
  wire                     cmd_in_ready;
  wire    [          57:0] cmd_out_data;
  wire    [           1:0] cmd_count;
  // verilator lint_off UNUSEDSIGNAL
  // beats follow the commands, the fill levels are only checked
  wire                     order_in_ready;
  wire                     order_out_valid;
  wire    [   ORDER_W-1:0] order_out_data;
  wire    [SLOT_CNT_W-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  // returned entries
  reg                      beat_valid_s1;
  // verilator lint_off UNUSEDSIGNAL
  // reserved and other commands' fields
  reg     [         511:0] beat_data_s1;
  // verilator lint_on UNUSEDSIGNAL
  reg                      beat_err_s1;
  reg     [           3:0] beat_job_s1;
  reg     [           5:0] beat_queue_s1;
  reg     [          11:0] beat_next_s1;
  wire    [           7:0] beat_opcode;
  wire    [          63:0] beat_len;
  wire    [          31:0] beat_sglcnt;
  wire    [          63:0] beat_rec;
  wire    [          63:0] beat_aux;
  wire                     beat_bad_put;
  wire                     beat_bad_get;
  wire                     beat_bad_migrate;
  wire                     beat_bad_scrub;
  reg                      beat_invalid_op;
  wire                     beat_invalid;
  wire                     beat_put;
  wire                     beat_read;
  wire                     beat_is_put;
  reg     [           5:0] dec_queue;
  reg                      ferr_valid;
  reg     [           5:0] ferr_queue;
  reg                      cqerr_valid_s1;
  reg                      cqerr_valid_s2;
  reg     [           5:0] cqerr_queue_s1;
  reg     [           5:0] cqerr_queue_s2;

  // entry store, one entry per job slot
  reg     [           5:0] entry_queue      [ 0:SLOTS-1];
  reg     [          57:0] entry_rec        [ 0:SLOTS-1];
  reg     [          63:0] entry_sgl        [ 0:SLOTS-1];
  reg     [          15:0] entry_sglcnt     [ 0:SLOTS-1];
  reg     [          63:0] entry_wide       [ 0:SLOTS-1];
  reg     [          31:0] entry_word       [ 0:SLOTS-1];
  reg     [           7:0] entry_code       [ 0:SLOTS-1];
  reg     [          19:0] entry_erase      [ 0:SLOTS-1];

  // admission queues of slot numbers
  // verilator lint_off UNUSEDSIGNAL
  // a queue as deep as the slots cannot overflow, the fill levels are only checked
  wire                     adm_in_ready;
  wire    [SLOT_CNT_W-1:0] adm_count;
  wire                     gadm_in_ready;
  wire    [SLOT_CNT_W-1:0] gadm_count;
  // verilator lint_on UNUSEDSIGNAL
  reg                      unbound;

  // eligibility per queue
  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      wire pending = cfg_enable && cfg_q_enable[q] && !cfg_q_drain[q] && !cpl_q_rerr[q] &&
          fetch_ptr[q] != cfg_q_sq_tail[q*12+:12];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_s1[q]        <= 1'b0;
          sts_q_pending[q] <= 1'b0;
        end else begin
          req_s1[q]        <= pending && cpl_q_room[q];
          sts_q_pending[q] <= pending;
        end
      end

      // the fetch pointer moves at the commit, the head when the entry has been read
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fetch_ptr[q] <= 12'd0;
          sq_head[q]   <= 12'd0;
        end else if (cfg_q_reset[q]) begin
          fetch_ptr[q] <= 12'd0;
          sq_head[q]   <= 12'd0;
        end else begin
          if (commit && queue_s4 == q) fetch_ptr[q] <= head_next;
          if (beat_valid_s1 && beat_queue_s1 == q) sq_head[q] <= beat_next_s1;
        end
      end

      assign sts_q_sq_head[q*12+:12] = sq_head[q];
      assign sts_q_fetching[q] = fetch_ptr[q] != sq_head[q];
    end
  endgenerate


  // arbiter stage one, per group
  always @(*) begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      grp_any[i]      = 1'b0;
      grp_any_hi[i]   = 1'b0;
      grp_first[i]    = 3'd0;
      grp_first_hi[i] = 3'd0;
      for (b = GROUP - 1; b >= 0; b = b - 1) begin
        if (req_s1[i*GROUP+b]) begin
          grp_any[i]   = 1'b1;
          grp_first[i] = b[2:0];
          if (i * GROUP + b > ptr) begin
            grp_any_hi[i]   = 1'b1;
            grp_first_hi[i] = b[2:0];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_any_s2    <= {GROUPS{1'b0}};
      grp_any_hi_s2 <= {GROUPS{1'b0}};
      cur_req_s2    <= 1'b0;
      cur_weight_s2 <= 8'd1;
      ptr_s2        <= 6'd0;
      count_s2      <= 8'd0;
      for (i = 0; i < GROUPS; i = i + 1) begin
        grp_first_s2[i]    <= 3'd0;
        grp_first_hi_s2[i] <= 3'd0;
      end
    end else begin
      grp_any_s2    <= grp_any;
      grp_any_hi_s2 <= grp_any_hi;
      for (i = 0; i < GROUPS; i = i + 1) begin
        grp_first_s2[i]    <= grp_first[i];
        grp_first_hi_s2[i] <= grp_first_hi[i];
      end
      cur_req_s2    <= req_s1[ptr];
      cur_weight_s2 <= cfg_q_weight[ptr*8+:8] == 8'd0 ? 8'd1 : cfg_q_weight[ptr*8+:8];
      ptr_s2        <= ptr;
      count_s2      <= count;
    end
  end

  // arbiter stage two, weighted round robin in index order
  assign can_fetch = cpl_slot_free != 16'd0 && cmd_count == 2'd0 && gap == 3'd0;

  always @(*) begin
    pick_valid = 1'b0;
    pick_hold  = 1'b0;
    pick_queue = ptr_s2;
    hi_found   = 1'b0;
    any_found  = 1'b0;
    for (i = 0; i < GROUPS; i = i + 1) begin
      if (i > {29'd0, ptr_s2[5:3]}) hi_vec[i] = grp_any_s2[i];
      else if (i == {29'd0, ptr_s2[5:3]}) hi_vec[i] = grp_any_hi_s2[i];
      else hi_vec[i] = 1'b0;
    end
    for (i = GROUPS - 1; i >= 0; i = i - 1) begin
      if (grp_any_s2[i]) begin
        any_found  = 1'b1;
        pick_queue = {i[2:0], grp_first_s2[i]};
      end
    end
    for (i = GROUPS - 1; i >= 0; i = i - 1) begin
      if (hi_vec[i]) begin
        hi_found   = 1'b1;
        pick_queue = {i[2:0], i[2:0] == ptr_s2[5:3] ? grp_first_hi_s2[i] : grp_first_s2[i]};
      end
    end
    pick_hold = cur_req_s2 && count_s2 < cur_weight_s2;
    if (pick_hold) begin
      pick_valid = 1'b1;
      pick_queue = ptr_s2;
    end else begin
      pick_valid = hi_found || any_found;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_s3 <= 1'b0;
      grant_queue_s3 <= 6'd0;
      grant_hold_s3  <= 1'b0;
      gap            <= 3'd0;
    end else begin
      grant_valid_s3 <= pick_valid && can_fetch;
      grant_queue_s3 <= pick_queue;
      grant_hold_s3  <= pick_hold;
      if (pick_valid && can_fetch) gap <= GRANT_GAP;
      else if (gap != 3'd0) gap <= gap - 3'd1;
    end
  end

  // commit stage one, queue fields and a free slot
  always @(*) begin
    slot_found = 1'b0;
    slot_pick  = 4'd0;
    for (i = 15; i >= 0; i = i - 1) begin
      if (cpl_slot_free[i]) begin
        slot_found = 1'b1;
        slot_pick  = i[3:0];
      end
    end
  end

  // the sq base is read from the context memory, and a grant that loses the read is retried
  assign ctx_rd_req   = grant_valid_s3;
  assign ctx_rd_queue = grant_queue_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= grant_valid_s3 && ctx_rd_grant;
  end

  // A fetch error or a CQ write error of the queue on its way to RING_ERROR stops the commit
  // already, so that no command of the queue is presented once RING_ERROR is set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqerr_valid_s1 <= 1'b0;
      cqerr_valid_s2 <= 1'b0;
    end else begin
      cqerr_valid_s1 <= cpl_cqerr_valid;
      cqerr_valid_s2 <= cqerr_valid_s1;
    end
  end

  always @(posedge clk) begin
    cqerr_queue_s1 <= cpl_cqerr_queue;
    cqerr_queue_s2 <= cqerr_queue_s1;
  end

  assign ring_stop = (beat_valid_s1 && beat_err_s1 && beat_queue_s1 == grant_queue_s3) ||
      (dec_valid && dec_err && dec_queue == grant_queue_s3) ||
      (ferr_valid && ferr_queue == grant_queue_s3) ||
      (cpl_cqerr_valid && cpl_cqerr_queue == grant_queue_s3) ||
      (cqerr_valid_s1 && cqerr_queue_s1 == grant_queue_s3) ||
      (cqerr_valid_s2 && cqerr_queue_s2 == grant_queue_s3);

  always @(posedge clk) begin
    queue_s4 <= grant_queue_s3;
    hold_s4 <= grant_hold_s3;
    head_s4 <= fetch_ptr[grant_queue_s3];
    tail_s4 <= cfg_q_sq_tail[grant_queue_s3*12+:12];
    mask_s4 <= ~(12'hFFF << cfg_q_size[grant_queue_s3*4+:4]);
    open_s4    <= cfg_enable && cfg_q_enable[grant_queue_s3] && !cfg_q_drain[grant_queue_s3] &&
        !cpl_q_rerr[grant_queue_s3] && cpl_q_room[grant_queue_s3] && !cfg_q_reset[grant_queue_s3] &&
        !ring_stop;
    slot_ok_s4 <= slot_found;
    slot_s4 <= slot_pick;
  end

  // commit stage two
  assign commit = valid_s4 && open_s4 && slot_ok_s4 && head_s4 != tail_s4 && cmd_in_ready &&
      order_in_ready;
  assign head_next = (head_s4 + 12'd1) & mask_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr   <= 6'd0;
      count <= 8'd0;
    end else if (commit) begin
      ptr   <= queue_s4;
      count <= hold_s4 ? count + 8'd1 : 8'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_valid <= 1'b0;
    else alloc_valid <= commit;
  end

  always @(posedge clk) begin
    alloc_job   <= slot_s4;
    alloc_queue <= queue_s4;
    alloc_index <= head_s4;
  end

  assign job_start_valid = alloc_valid;
  assign job_start_job   = alloc_job;

  // The command is pushed one cycle after the commit, so that the add starts from a flop and not
  // from the memory. Grants wait for an empty command queue, so it still has room then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_s5 <= 1'b0;
    else push_s5 <= commit;
  end

  always @(posedge clk) begin
    base_s5 <= ctx_sq_base;
    head_s5 <= head_s4;
  end

  en_fifo #(
      .WIDTH(58),
      .DEPTH(2)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_s5),
      .in_ready (cmd_in_ready),
      .in_data  (base_s5 + {46'd0, head_s5}),
      .out_valid(rd_cmd_valid),
      .out_ready(rd_cmd_ready),
      .out_data (cmd_out_data),
      .count    (cmd_count)
  );

  assign rd_cmd_addr   = {cmd_out_data, 6'd0};
  assign rd_cmd_len    = EN_SQE_BYTES[23:0];
  assign rd_cmd_job    = 4'd0;
  assign rd_cmd_tagged = 1'b0;
  assign rd_cmd_eop    = 1'b1;

  // every fetch holds a slot, so the order fifo never holds more than SLOTS entries
  en_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(SLOTS)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit),
      .in_ready (order_in_ready),
      .in_data  ({head_next, queue_s4, slot_s4}),
      .out_valid(order_out_valid),
      .out_ready(rd_dat_valid),
      .out_data (order_out_data),
      .count    (order_count)
  );

  // returned entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_s1 <= 1'b0;
    else beat_valid_s1 <= rd_dat_valid;
  end

  always @(posedge clk) begin
    if (rd_dat_valid) begin
      beat_data_s1  <= rd_dat_data;
      beat_err_s1   <= rd_dat_err;
      beat_job_s1   <= order_out_data[3:0];
      beat_queue_s1 <= order_out_data[9:4];
      beat_next_s1  <= order_out_data[21:10];
    end
  end

  // the credit of every beat returns as it lands, whatever becomes of its entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_credit <= 1'b0;
    else rd_credit <= rd_dat_valid;
  end

  // entry checks
  assign beat_opcode = beat_data_s1[EN_SQE_OPCODE+:8];
  assign beat_len = beat_data_s1[EN_SQE_LEN+:64];
  assign beat_sglcnt = beat_data_s1[EN_SQE_SGLCNT+:32];
  assign beat_rec = beat_data_s1[EN_SQE_REC+:64];
  assign beat_aux = beat_data_s1[EN_SQE_AUX+:64];
  assign beat_bad_put = beat_len == 64'd0 || beat_len[63:32] != 32'd0 || beat_sglcnt == 32'd0 ||
      beat_sglcnt[31:16] != 16'd0;
  assign beat_bad_get = beat_sglcnt == 32'd0 || beat_sglcnt[31:16] != 16'd0;
  assign beat_bad_migrate = beat_aux[5:0] != 6'd0;
  assign beat_bad_scrub = beat_aux[3:0] != 4'd0;

  always @(*) begin
    case (beat_opcode)
      EN_OP_PUT: beat_invalid_op = beat_bad_put;
      EN_OP_GET: beat_invalid_op = beat_bad_get;
      EN_OP_MIGRATE: beat_invalid_op = beat_bad_migrate;
      EN_OP_SCRUB: beat_invalid_op = beat_bad_scrub;
      default: beat_invalid_op = 1'b1;
    endcase
  end

  assign beat_invalid = beat_invalid_op || beat_rec[5:0] != 6'd0;
  assign beat_is_put = beat_opcode == EN_OP_PUT;
  assign beat_put = beat_valid_s1 && !beat_err_s1 && !beat_invalid && beat_is_put;
  assign beat_read = beat_valid_s1 && !beat_err_s1 && !beat_invalid && !beat_is_put;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid  <= 1'b0;
      ferr_valid <= 1'b0;
    end else begin
      dec_valid  <= beat_valid_s1;
      ferr_valid <= dec_valid && dec_err;
    end
  end

  always @(posedge clk) begin
    dec_job     <= beat_job_s1;
    dec_queue   <= beat_queue_s1;
    dec_err     <= beat_err_s1;
    dec_invalid <= beat_invalid;
    dec_cmd_id  <= beat_data_s1[EN_SQE_CMDID+:16];
    dec_len     <= beat_len[31:0];
    ferr_queue  <= dec_queue;
  end

  // Every beat writes the entry of its own slot, which no queue names before this write. A PUT
  // keeps ctime, len and policy where a read-path entry keeps aux, auxlen and its opcode.
  always @(posedge clk) begin
    if (beat_valid_s1) begin
      entry_queue[beat_job_s1] <= beat_queue_s1;
      entry_rec[beat_job_s1] <= beat_rec[63:6];
      entry_sgl[beat_job_s1] <= beat_data_s1[EN_SQE_SGL+:64];
      entry_sglcnt[beat_job_s1] <= beat_sglcnt[15:0];
      entry_wide[beat_job_s1] <= beat_is_put ? beat_data_s1[EN_SQE_CTIME+:64] : beat_aux;
      entry_word[beat_job_s1] <= beat_is_put ? beat_len[31:0] : beat_data_s1[EN_SQE_AUXLEN+:32];
      entry_code[beat_job_s1] <= beat_is_put ? {2'd0, beat_data_s1[EN_SQE_POLICY+:6]} : beat_opcode;
      entry_erase[beat_job_s1] <= beat_data_s1[EN_SQE_ERASE+:20];
    end
  end

  // admission queue, PUT entries
  en_fifo #(
      .WIDTH(4),
      .DEPTH(SLOTS)
  ) u_adm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_put),
      .in_ready (adm_in_ready),
      .in_data  (beat_job_s1),
      .out_valid(adm_valid),
      .out_ready(adm_ready),
      .out_data (adm_job),
      .count    (adm_count)
  );

  assign adm_queue  = entry_queue[adm_job];
  assign adm_len    = entry_word[adm_job];
  assign adm_ctime  = entry_wide[adm_job];
  assign adm_policy = entry_code[adm_job][5:0];
  assign adm_sgl    = entry_sgl[adm_job];
  assign adm_sglcnt = entry_sglcnt[adm_job];
  assign adm_rec    = {entry_rec[adm_job], 6'd0};

  // read-path queue, GET, MIGRATE and SCRUB entries
  en_fifo #(
      .WIDTH(4),
      .DEPTH(SLOTS)
  ) u_gadm_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_read),
      .in_ready (gadm_in_ready),
      .in_data  (beat_job_s1),
      .out_valid(gadm_valid),
      .out_ready(gadm_ready),
      .out_data (gadm_job),
      .count    (gadm_count)
  );

  assign gadm_queue  = entry_queue[gadm_job];
  assign gadm_op     = entry_code[gadm_job];
  assign gadm_rec    = {entry_rec[gadm_job], 6'd0};
  assign gadm_sgl    = entry_sgl[gadm_job];
  assign gadm_sglcnt = entry_sglcnt[gadm_job];
  assign gadm_erase  = entry_erase[gadm_job];
  assign gadm_aux    = entry_wide[gadm_job];
  assign gadm_auxlen = entry_word[gadm_job];

  // A fetched entry may be a GET whose profile is known only once en_get has read its record, so
  // every profile counts as busy from the commit until the entry has left the read-path queue.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) unbound <= 1'b0;
    else unbound <= commit || order_out_valid || beat_valid_s1 || gadm_valid;
  end

  assign hprof_busy = {8{unbound}};

endmodule

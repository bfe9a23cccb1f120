module en_hfc_build_code (
    input clk,
    input rst_n,

    input clear,

    // class counts in symbol order
    input        load,
    input [16:0] load_count,

    input      start,
    output     ready,

    // symbol walk, symbol x at the head after x steps
    input             step,
    input             restart,
    output reg [ 3:0] head_len,
    output     [10:0] head_code
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SYMBOLS = 256;
  localparam integer WEIGHT_W = 17;
  localparam integer DEPTH_MAX = 24;
  localparam integer MAXLEN = EN_ARC_MAXLEN;
  localparam integer LIMIT_LOW = MAXLEN + 1;
  localparam [3:0] MAXLEN_4 = MAXLEN[3:0];
  localparam integer LEVELS = 32;
  localparam integer TABLE = 16;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_PREP = 3'd1;
  localparam [2:0] S_MERGE = 3'd2;
  localparam [2:0] S_DEPTH = 3'd3;
  localparam [2:0] S_LIMIT = 3'd4;
  localparam [2:0] S_TABLE = 3'd5;
  localparam [2:0] S_READY = 3'd6;

  reg  [    2:0] state;
  reg  [    8:0] m;

  // symbol arrays
  reg  [WEIGHT_W-1:0] count     [0:SYMBOLS-1];
  reg  [    7:0] rank      [0:SYMBOLS-1];
  reg  [SYMBOLS-1:0] used;

  // node arrays
  reg  [WEIGHT_W-1:0] node_w    [0:SYMBOLS-1];
  reg  [    7:0] parent    [0:SYMBOLS-1];
  reg  [    1:0] leaf_children [0:SYMBOLS-1];
  reg  [    4:0] depth     [0:SYMBOLS-1];

  // length histogram and code tables
  reg  [    8:0] bits      [0:LEVELS-1];
  reg  [    8:0] below     [0:TABLE-1];
  reg  [   11:0] first     [0:TABLE-1];
  reg  [   11:0] next_code [0:TABLE-1];

  assign ready   = (state == S_READY);

  // rank by broadcast, the new symbol being higher than every loaded one
  wire             load_used = (load_count != {WEIGHT_W{1'b0}});
  wire [ SYMBOLS-1:0] lower;
  wire [ SYMBOLS-1:0] bump;
  genvar gy;
  generate
    for (gy = 0; gy < SYMBOLS; gy = gy + 1) begin : g_cmp
      assign lower[gy] = used[gy] && (count[gy] < load_count);
      assign bump[gy]  = used[gy] && load_used && !lower[gy];
    end
  endgenerate

  // popcount tree, to groups of 16
  genvar gl;
  genvar gn;
  generate
    for (gl = 0; gl <= 4; gl = gl + 1) begin : g_level
      for (gn = 0; gn < (SYMBOLS >> gl); gn = gn + 1) begin : g_node
        wire [gl:0] sum;
        if (gl == 0) begin : g_leaf
          assign sum = lower[gn];
        end else begin : g_add
          assign sum = {1'b0, g_level[gl-1].g_node[2*gn].sum} + {1'b0, g_level[gl-1].g_node[2*gn+1].sum};
        end
      end
    end
  endgenerate
  wire [79:0] group_sums;
  genvar gg;
  generate
    for (gg = 0; gg < 16; gg = gg + 1) begin : g_group
      assign group_sums[5*gg+:5] = g_level[4].g_node[gg].sum;
    end
  endgenerate

  // the count is finished a cycle later and added where the new symbol has moved to. Position 0
  // holds no loaded symbol during a load, so the count stays below 256.
  reg  [4:0] late_group[0:15];
  reg        late;
  reg  [8:0] late_sum;
  integer g;
  always @* begin
    late_sum = 9'd0;
    for (g = 0; g < 16; g = g + 1) late_sum = late_sum + {4'd0, late_group[g]};
  end

  // merge registers
  reg  [    8:0] leaf_head;
  reg  [    7:0] node_head;
  reg  [    7:0] node_tail;
  reg  [WEIGHT_W-1:0] leaf_w0;
  reg  [WEIGHT_W-1:0] leaf_w1;
  reg  [WEIGHT_W-1:0] node_w0;
  reg  [WEIGHT_W-1:0] node_w1;

  // weights of the leaves two and three places on in sorted order
  wire [    8:0] cam_index = (state == S_PREP) ? 9'd0 : leaf_head + 9'd2;
  reg  [WEIGHT_W-1:0] cam_w2;
  reg  [WEIGHT_W-1:0] cam_w3;
  integer y;
  always @* begin
    cam_w2 = {WEIGHT_W{1'b0}};
    cam_w3 = {WEIGHT_W{1'b0}};
    for (y = 0; y < SYMBOLS; y = y + 1) begin
      if (used[y] && {1'b0, rank[y]} == cam_index) cam_w2 = cam_w2 | count[y];
      if (used[y] && {1'b0, rank[y]} == cam_index + 9'd1) cam_w3 = cam_w3 | count[y];
    end
  end

  // two picks per join, the leaf first on equal weights
  wire [    8:0] node_end = {1'b0, node_tail};
  wire [    8:0] node_at0 = {1'b0, node_head};
  wire           leaf_ok0 = leaf_head < m;
  wire           leaf_ok1 = leaf_head + 9'd1 < m;
  wire           node_ok0 = node_at0 < node_end;
  wire           node_ok1 = node_at0 + 9'd1 < node_end;
  wire           first_leaf = leaf_ok0 && (!node_ok0 || leaf_w0 <= node_w0);
  wire           second_leaf = first_leaf ? (leaf_ok1 && (!node_ok0 || leaf_w1 <= node_w0))
      : (leaf_ok0 && (!node_ok1 || leaf_w0 <= node_w1));
  wire [WEIGHT_W-1:0] first_w = first_leaf ? leaf_w0 : node_w0;
  wire [WEIGHT_W-1:0] second_w = first_leaf ? (second_leaf ? leaf_w1 : node_w0)
      : (second_leaf ? leaf_w0 : node_w1);
  wire [WEIGHT_W-1:0] join_w = first_w + second_w;
  wire [    1:0] leaves_taken = {1'b0, first_leaf} + {1'b0, second_leaf};
  wire [    1:0] nodes_taken = 2'd2 - leaves_taken;
  wire           merge_end = (node_tail + 8'd2 == m[7:0]);

  // node weights at the next heads, the node made in this cycle by bypass
  reg  [WEIGHT_W-1:0] node_ahead [0:3];
  integer a;
  always @* begin
    for (a = 0; a < 4; a = a + 1)
    node_ahead[a] = (node_at0 + a[8:0] == node_end) ? join_w : node_w[node_head+a[7:0]];
  end

  // depth pass, from the root down
  reg  [    7:0] node_at;
  wire [    7:0] root = m[7:0] - 8'd2;
  wire [    4:0] node_depth = (node_at == root) ? 5'd0 : depth[parent[node_at]] + 5'd1;
  wire [    4:0] leaf_depth = node_depth + 5'd1;

  reg            hold_valid;
  reg  [    4:0] hold_depth;
  reg  [    1:0] hold_children;

  // limit loop. The levels below level - 1 are kept as a mask in flops, and the donor is found
  // one-hot, so that its count is an and-or and not a priority encoder followed by a mux.
  reg  [    4:0] level;
  reg  [LEVELS-1:0] under;
  reg  [LEVELS-1:0] donor_hot;
  reg  [LEVELS-1:0] donor_cand;
  reg  [    4:0] donor;
  reg  [    8:0] donor_bits;
  wire [4:0] level_less1 = level - 5'd1;
  integer d;
  always @* begin
    donor_cand = {LEVELS{1'b0}};
    for (d = 1; d < DEPTH_MAX; d = d + 1) donor_cand[d] = under[d] && bits[d] != 9'd0;
    donor      = 5'd0;
    donor_bits = 9'd0;
    for (d = 0; d < LEVELS; d = d + 1) begin
      donor_hot[d] = donor_cand[d] && (donor_cand >> (d + 1)) == {LEVELS{1'b0}};
      if (donor_hot[d]) begin
        donor      = donor | d[4:0];
        donor_bits = donor_bits | bits[d];
      end
    end
  end

  // passes of the loop taken at once: all those with the donor just below the level, or the
  // climb of the donor up to there, one level per pass, and the two passes that follow it
  wire [8:0] pairs = {1'b0, bits[level][8:1]};
  wire [8:0] batch = (pairs < donor_bits) ? pairs : donor_bits;
  wire [4:0] gap_up = level - 5'd2 - donor;
  wire [4:0] climb = (pairs < {4'd0, gap_up}) ? pairs[4:0] : gap_up;
  wire [4:0] climb_top = donor + climb;
  wire [8:0] pairs_left = pairs - {4'd0, climb};
  wire [1:0] after = (climb != gap_up) ? 2'd0 : (pairs_left > 9'd2) ? 2'd2 : pairs_left[1:0];

  // what a pass adds to and takes from each level. The terms of either side never meet on one
  // level, so each side is a mux and the update a single add.
  wire [8:0] batch_two = {batch[7:0], 1'b0};
  wire [8:0] batch_three = batch_two + batch;
  reg  [8:0] pass_add [0:DEPTH_MAX];
  reg  [8:0] pass_sub [0:DEPTH_MAX];
  integer p;
  always @* begin
    for (p = 0; p <= DEPTH_MAX; p = p + 1) begin
      pass_add[p] = 9'd0;
      pass_sub[p] = 9'd0;
      if (gap_up == 5'd0) begin
        if (p[4:0] == level_less1) pass_add[p] = batch_three;
        if (p[4:0] == level) pass_sub[p] = batch_two;
        else if (donor_hot[p]) pass_sub[p] = batch;
      end else begin
        if (p[4:0] == level_less1) pass_add[p] = {4'd0, climb} + {7'd0, after} + {6'd0, after, 1'b0};
        else if (p[4:0] > donor && p[4:0] < climb_top) pass_add[p] = 9'd1;
        else if (p[4:0] == climb_top) pass_add[p] = 9'd2 - {7'd0, after};
        if (p[4:0] == level) pass_sub[p] = {3'd0, climb, 1'b0} + {6'd0, after, 1'b0};
        else if (donor_hot[p]) pass_sub[p] = 9'd1;
      end
    end
  end

  // code length of the head symbol
  wire [8:0] from_top = m - 9'd1 - {1'b0, rank[0]};
  integer l;
  always @* begin
    head_len = 4'd1;
    for (l = 1; l < MAXLEN; l = l + 1) if (below[l] <= from_top) head_len = l[3:0] + 4'd1;
    if (!used[0]) head_len = 4'd0;
  end
  assign head_code = (head_len == 4'd0) ? 11'd0 : next_code[head_len][10:0];

  reg [3:0] table_level;
  reg [8:0] table_total;
  reg [11:0] table_code;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      m         <= 9'd0;
      used      <= {SYMBOLS{1'b0}};
      leaf_head <= 9'd0;
      node_head <= 8'd0;
      node_tail <= 8'd0;
      leaf_w0   <= {WEIGHT_W{1'b0}};
      leaf_w1   <= {WEIGHT_W{1'b0}};
      node_w0   <= {WEIGHT_W{1'b0}};
      node_w1   <= {WEIGHT_W{1'b0}};
      node_at   <= 8'd0;
      level     <= 5'd0;
      under     <= {LEVELS{1'b0}};
      late      <= 1'b0;
      hold_valid    <= 1'b0;
      hold_depth    <= 5'd0;
      hold_children <= 2'd0;
      for (g = 0; g < 16; g = g + 1) late_group[g] <= 5'd0;
      table_level <= 4'd0;
      table_total <= 9'd0;
      table_code  <= 12'd0;
      for (y = 0; y < SYMBOLS; y = y + 1) begin
        count[y] <= {WEIGHT_W{1'b0}};
        rank[y]  <= 8'd0;
      end
      for (y = 0; y < SYMBOLS; y = y + 1) begin
        node_w[y] <= {WEIGHT_W{1'b0}};
        parent[y] <= 8'd0;
        leaf_children[y]   <= 2'd0;
        depth[y]  <= 5'd0;
      end
      for (d = 0; d < LEVELS; d = d + 1) bits[d] <= 9'd0;
      for (l = 0; l < TABLE; l = l + 1) begin
        below[l]     <= 9'd0;
        first[l]     <= 12'd0;
        next_code[l] <= 12'd0;
      end
    end else if (clear) begin
      state     <= S_IDLE;
      m         <= 9'd0;
      used      <= {SYMBOLS{1'b0}};
      leaf_head <= 9'd0;
      node_head <= 8'd0;
      node_tail <= 8'd0;
      late      <= 1'b0;
      hold_valid <= 1'b0;
      for (d = 0; d < LEVELS; d = d + 1) bits[d] <= 9'd0;
    end else begin
      case (state)
        S_IDLE: begin
          late <= load;
          for (g = 0; g < 16; g = g + 1) late_group[g] <= group_sums[5*g+:5];
          if (load) begin
            for (y = 0; y < SYMBOLS - 1; y = y + 1) begin
              count[y] <= count[y+1];
              rank[y]  <= rank[y+1] + {7'd0, bump[y+1]};
              used[y]  <= used[y+1];
            end
            if (late) rank[SYMBOLS-2] <= rank[SYMBOLS-1] + {7'd0, bump[SYMBOLS-1]} + late_sum[7:0];
            count[SYMBOLS-1] <= load_count;
            rank[SYMBOLS-1]  <= 8'd0;
            used[SYMBOLS-1]  <= load_used;
            m                <= m + {8'd0, load_used};
          end else if (late) begin
            rank[SYMBOLS-1] <= rank[SYMBOLS-1] + late_sum[7:0];
          end
          if (start) begin
            if (m < 9'd2) begin
              bits[1]   <= {8'd0, m[0]};
              state     <= S_TABLE;
              table_level <= 4'd1;
              table_total <= 9'd0;
              table_code  <= 12'd0;
            end else begin
              state <= S_PREP;
            end
          end
        end

        S_PREP: begin
          leaf_w0 <= cam_w2;
          leaf_w1 <= cam_w3;
          state   <= S_MERGE;
        end

        // two-queue merge, one join per cycle
        S_MERGE: begin
          leaf_head         <= leaf_head + {7'd0, leaves_taken};
          node_head         <= node_head + {6'd0, nodes_taken};
          node_tail         <= node_tail + 8'd1;
          node_w[node_tail] <= join_w;
          leaf_children[node_tail]   <= leaves_taken;
          if (nodes_taken != 2'd0) parent[node_head] <= node_tail;
          if (nodes_taken == 2'd2) parent[node_head+8'd1] <= node_tail;
          case (leaves_taken)
            2'd0: ;
            2'd1: begin
              leaf_w0 <= leaf_w1;
              leaf_w1 <= cam_w2;
            end
            default: begin
              leaf_w0 <= cam_w2;
              leaf_w1 <= cam_w3;
            end
          endcase
          node_w0 <= node_ahead[nodes_taken];
          node_w1 <= node_ahead[nodes_taken+2'd1];
          if (merge_end) begin
            state   <= S_DEPTH;
            node_at <= m[7:0] - 8'd2;
          end
        end

        // the count of a node's leaves lands a cycle later, off the path through the two lookups
        S_DEPTH: begin
          depth[node_at] <= node_depth;
          hold_depth     <= leaf_depth;
          hold_children  <= leaf_children[node_at];
          hold_valid     <= 1'b1;
          if (hold_valid) bits[hold_depth] <= bits[hold_depth] + {7'd0, hold_children};
          node_at        <= node_at - 8'd1;
          if (node_at == 8'd0) begin
            state <= S_LIMIT;
            level <= DEPTH_MAX[4:0];
            under <= {{(LEVELS - DEPTH_MAX + 1) {1'b0}}, {(DEPTH_MAX - 1) {1'b1}}};
          end
        end

        // move pairs of deep leaves up until no length exceeds the limit
        S_LIMIT: begin
          if (hold_valid) begin
            bits[hold_depth] <= bits[hold_depth] + {7'd0, hold_children};
            hold_valid       <= 1'b0;
          end else if (bits[level] == 9'd0) begin
            if (level == LIMIT_LOW[4:0]) begin
              state     <= S_TABLE;
              table_level <= 4'd1;
              table_total <= 9'd0;
              table_code  <= 12'd0;
            end else begin
              level <= level - 5'd1;
              under <= under >> 1;
            end
          end else begin
            for (e = 0; e <= DEPTH_MAX; e = e + 1) bits[e] <= bits[e] + pass_add[e] - pass_sub[e];
          end
        end

        S_TABLE: begin
          if (table_level < MAXLEN_4) below[table_level] <= table_total + bits[{1'b0, table_level}];
          first[table_level]     <= table_code;
          next_code[table_level] <= table_code;
          table_total            <= table_total + bits[{1'b0, table_level}];
          table_code             <= (table_code + {3'd0, bits[{1'b0, table_level}]}) << 1;
          table_level            <= table_level + 4'd1;
          if (table_level == MAXLEN_4) state <= S_READY;
        end

        S_READY: begin
          if (step) begin
            for (y = 0; y < SYMBOLS; y = y + 1) begin
              rank[y]  <= rank[(y+1)%SYMBOLS];
              used[y]  <= used[(y+1)%SYMBOLS];
            end
            if (head_len != 4'd0) next_code[head_len] <= next_code[head_len] + 12'd1;
          end
          if (restart) for (l = 1; l <= MAXLEN; l = l + 1) next_code[l] <= first[l];
        end

        default: state <= S_IDLE;
      endcase
    end
  end

endmodule

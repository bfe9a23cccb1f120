module en_rs_cache (
    input clk,
    input rst_n,

    // lookup
    input  [  2:0] look_profile,
    input  [ 15:0] look_erase,
    input  [ 19:0] look_surv,
    output         look_hit,
    output [127:0] look_inv,

    // insert
    input         ins_valid,
    input [  2:0] ins_profile,
    input [ 15:0] ins_erase,
    input [ 19:0] ins_surv,
    input [127:0] ins_inv,

    // profile rewrite
    input       flush_valid,
    input [2:0] flush_profile
);

  localparam integer ENTRIES = 4;
  localparam [1:0] OLDEST = 2'd3;

  integer               i;
  integer               entry;
  integer               candidate;

  reg     [ENTRIES-1:0] ent_valid;
  reg     [        2:0] ent_profile[0:ENTRIES-1];
  reg     [       15:0] ent_erase  [0:ENTRIES-1];
  reg     [       19:0] ent_surv   [0:ENTRIES-1];
  reg     [      127:0] ent_inv    [0:ENTRIES-1];
  reg     [        1:0] ent_age    [0:ENTRIES-1];

  // lookup, blind to an entry flushed in the same cycle
  reg     [ENTRIES-1:0] look_match;
  reg     [      127:0] look_data;

  always @(*) begin
    look_data = 128'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      look_match[entry] = ent_valid[entry] && ent_profile[entry] == look_profile &&
          ent_erase[entry] == look_erase && ent_surv[entry] == look_surv &&
          !(flush_valid && flush_profile == ent_profile[entry]);
      if (look_match[entry]) begin
        look_data = ent_inv[entry];
      end
    end
  end

  assign look_hit = |look_match;
  assign look_inv = look_data;

  // victim: the first free entry, else the oldest
  reg [1:0] victim;
  reg       victim_free;

  always @(*) begin
    victim      = 2'd0;
    victim_free = 1'b0;
    for (candidate = ENTRIES - 1; candidate >= 0; candidate = candidate - 1) begin
      if (!ent_valid[candidate]) begin
        victim      = candidate[1:0];
        victim_free = 1'b1;
      end
    end
    if (!victim_free) begin
      for (candidate = 0; candidate < ENTRIES; candidate = candidate + 1) begin
        if (ent_age[candidate] == OLDEST) begin
          victim = candidate[1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        ent_profile[i] <= 3'd0;
        ent_erase[i]   <= 16'd0;
        ent_surv[i]    <= 20'd0;
        ent_age[i]     <= i[1:0];
      end
    end else begin
      if (ins_valid) begin
        for (i = 0; i < ENTRIES; i = i + 1) begin
          if (ent_age[i] < ent_age[victim]) begin
            ent_age[i] <= ent_age[i] + 2'd1;
          end
        end
        ent_age[victim]     <= 2'd0;
        ent_valid[victim]   <= 1'b1;
        ent_profile[victim] <= ins_profile;
        ent_erase[victim]   <= ins_erase;
        ent_surv[victim]    <= ins_surv;
      end
      if (flush_valid) begin
        for (i = 0; i < ENTRIES; i = i + 1) begin
          if (ent_profile[i] == flush_profile && !(ins_valid && victim == i[1:0])) begin
            ent_valid[i] <= 1'b0;
          end
        end
        if (ins_valid && ins_profile == flush_profile) begin
          ent_valid[victim] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ins_valid) begin
      ent_inv[victim] <= ins_inv;
    end
  end

endmodule

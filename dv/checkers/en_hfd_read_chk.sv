module en_hfd_read_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic [203:0] start_len,
    input logic         rd_en,
    input logic [ 11:0] grant,
    input logic [ 11:0] sin_valid,
    input logic [ 11:0] sin_ready,
    input logic [383:0] sin_data,
    input logic [ 35:0] sin_bytes,
    input logic [ 11:0] sin_last
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_grant_one :
  assert property ($onehot0(grant) && rd_en == (grant != 12'd0))
  else $error("en_hfd_read: grant %b", grant);

  for (genvar s = 0; s < 12; s++) begin : g_stream
    a_hold :
    assert property (sin_valid[s] && !sin_ready[s] |=> sin_valid[s] && $stable(
        {sin_data[32*s+:32], sin_bytes[3*s+:3], sin_last[s]}
    ))
    else $error("en_hfd_read: stream %0d word changed while it waited", s);
    a_bytes :
    assert property (sin_valid[s] |-> sin_bytes[3*s+:3] >= 3'd1 && sin_bytes[3*s+:3] <= 3'd4 &&
        (sin_last[s] || sin_bytes[3*s+:3] == 3'd4))
    else $error("en_hfd_read: stream %0d word of %0d bytes", s, sin_bytes[3*s+:3]);
  end

  // every stream delivers exactly its length
  int left[12];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 12; s++) left[s] = 0;
    end else begin
      for (int s = 0; s < 12; s++) begin
        if (sin_valid[s] && sin_ready[s]) begin
          left[s] -= int'(sin_bytes[3*s+:3]);
          if (left[s] < 0) $error("en_hfd_read: stream %0d longer than its length", s);
          if (sin_last[s] && left[s] != 0)
            $error("en_hfd_read: stream %0d ends %0d bytes short", s, left[s]);
        end
        if (start) begin
          if (left[s] != 0)
            $error("en_hfd_read: stream %0d restarted with %0d bytes left", s, left[s]);
          left[s] = int'(start_len[17*s+:17]);
        end
      end
    end
  end

endmodule

bind en_hfd_read en_hfd_read_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_len(start_len),
    .rd_en(rd_en),
    .grant(grant),
    .sin_valid(sin_valid),
    .sin_ready(sin_ready),
    .sin_data(sin_data),
    .sin_bytes(sin_bytes),
    .sin_last(sin_last)
);

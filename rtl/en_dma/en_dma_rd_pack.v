module en_dma_rd_pack #(
    parameter integer CLIENTS = 7,
    parameter integer CL_W    = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [       CL_W-1:0] in_client,
    input  wire [            5:0] in_lo,
    input  wire [            6:0] in_bytes,
    input  wire                   in_eop,
    input  wire                   in_err,
    input  wire [          511:0] in_data,
    input  wire                   in_done,
    input  wire [            3:0] in_job,
    output reg  [    CLIENTS-1:0] dat_valid,
    output reg  [CLIENTS*512-1:0] dat_data,
    output reg  [  CLIENTS*7-1:0] dat_bytes,
    output reg  [    CLIENTS-1:0] dat_eop,
    output reg  [    CLIENTS-1:0] dat_err,
    output reg                    done_valid,
    output reg  [            3:0] done_job,
    output wire                   skid_overrun
);

  // s3: packing position of the client
  reg     [CLIENTS*6-1:0] pack_pos;
  reg     [          5:0] in_pos;
  integer                 source;
  always @* begin
    in_pos = 6'd0;
    for (source = 0; source < CLIENTS; source = source + 1) begin
      if (in_client == source[CL_W-1:0]) in_pos = pack_pos[source*6+:6];
    end
  end
  wire [     6:0] in_sum = {1'b0, in_pos} + in_bytes;

  reg             s3_valid;
  reg  [CL_W-1:0] s3_client;
  reg  [     5:0] s3_shift;
  reg  [    63:0] s3_keep;
  reg  [     6:0] s3_sum;
  reg             s3_eop;
  reg             s3_err;
  reg  [   511:0] s3_data;
  reg             s3_done;
  reg  [     3:0] s3_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_done  <= 1'b0;
      pack_pos <= {(CLIENTS * 6) {1'b0}};
    end else begin
      s3_valid <= in_valid;
      s3_done  <= in_done;
      if (in_valid) begin
        pack_pos[in_client*6+:6] <= in_eop ? 6'd0 : in_sum[5:0];
      end
    end
  end

  integer lane;
  always @(posedge clk) begin
    s3_client <= in_client;
    s3_shift  <= in_pos - in_lo;
    for (lane = 0; lane < 64; lane = lane + 1) begin
      s3_keep[lane] <= (lane[5:0] < in_pos);
    end
    s3_sum  <= in_sum;
    s3_eop  <= in_eop;
    s3_err  <= in_err;
    s3_data <= in_data;
    s3_job  <= in_job;
  end

  // s4: rotate the beat to its lanes
  reg [511:0] rotate;
  always @* begin
    rotate = s3_data;
    if (s3_shift[0]) rotate = {rotate[503:0], rotate[511:504]};
    if (s3_shift[1]) rotate = {rotate[495:0], rotate[511:496]};
    if (s3_shift[2]) rotate = {rotate[479:0], rotate[511:480]};
    if (s3_shift[3]) rotate = {rotate[447:0], rotate[511:448]};
    if (s3_shift[4]) rotate = {rotate[383:0], rotate[511:384]};
    if (s3_shift[5]) rotate = {rotate[255:0], rotate[511:256]};
  end

  reg            s4_valid;
  reg [CL_W-1:0] s4_client;
  reg [    63:0] s4_keep;
  reg [     6:0] s4_sum;
  reg            s4_eop;
  reg            s4_err;
  reg [   511:0] s4_data;
  reg            s4_done;
  reg [     3:0] s4_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_done  <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_done  <= s3_done;
    end
  end

  always @(posedge clk) begin
    s4_client <= s3_client;
    s4_keep   <= s3_keep;
    s4_sum    <= s3_sum;
    s4_eop    <= s3_eop;
    s4_err    <= s3_err;
    s4_data   <= rotate;
    s4_job    <= s3_job;
  end

  // s5: merge with the residue and emit up to two beats
  // the residue of the s3 client is read while s4 may still write it, so that write is passed on
  reg     [CLIENTS-1:0] residue_err;
  reg                   s4_residue_err;
  wire    [      511:0] residue_rd_data;
  reg                   residue_bypass;
  reg     [      511:0] residue_last;
  wire    [      511:0] residue_wr_data;
  wire    [      511:0] s4_residue = residue_bypass ? residue_last : residue_rd_data;
  integer               owner;
  always @* begin
    s4_residue_err = 1'b0;
    for (owner = 0; owner < CLIENTS; owner = owner + 1) begin
      if (s4_client == owner[CL_W-1:0]) begin
        s4_residue_err = residue_err[owner];
      end
    end
  end

  en_ram_1r1w #(
      .WIDTH(512),
      .DEPTH(CLIENTS),
      .HOLD (0)
  ) u_residue (
      .clk    (clk),
      .rd_en  (s3_valid),
      .rd_addr(s3_client),
      .rd_data(residue_rd_data),
      .wr_en  (s4_valid),
      .wr_addr(s4_client),
      .wr_data(residue_wr_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_bypass <= 1'b0;
    end else begin
      residue_bypass <= s3_valid && s4_valid && (s3_client == s4_client);
    end
  end

  always @(posedge clk) begin
    if (s4_valid) residue_last <= residue_wr_data;
  end

  reg     [511:0] merged;
  integer         column;
  always @* begin
    for (column = 0; column < 64; column = column + 1) begin
      merged[column*8+:8] = s4_keep[column] ? s4_residue[column*8+:8] : s4_data[column*8+:8];
    end
  end

  wire       s4_wrap = s4_sum[6];
  wire       s4_spill = s4_eop && s4_wrap && (s4_sum[5:0] != 6'd0);
  wire       first_valid = s4_valid && (s4_wrap || s4_eop);
  wire [6:0] first_bytes = s4_wrap ? 7'd64 : s4_sum;
  wire       first_eop = s4_eop && !s4_spill;
  wire       first_err = s4_residue_err || s4_err;
  wire       second_valid = s4_valid && s4_spill;
  wire [6:0] second_bytes = {1'b0, s4_sum[5:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_err <= {CLIENTS{1'b0}};
    end else if (s4_valid) begin
      if (s4_eop) begin
        residue_err[s4_client] <= 1'b0;
      end else if (s4_wrap) begin
        residue_err[s4_client] <= s4_err && (s4_sum[5:0] != 6'd0);
      end else begin
        residue_err[s4_client] <= s4_residue_err || s4_err;
      end
    end
  end

  assign residue_wr_data = s4_wrap ? s4_data : merged;

  // the command counts as finished once its last beat leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_job   <= 4'd0;
    end else begin
      done_valid <= s4_done;
      done_job   <= s4_job;
    end
  end

  // client outputs with one spare beat each
  wire [CLIENTS-1:0] overrun;
  assign skid_overrun = |overrun;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_out
      wire         mine_first = first_valid && (s4_client == c);
      wire         mine_second = second_valid && (s4_client == c);
      reg          skid_valid;
      reg  [511:0] skid_data;
      reg  [  6:0] skid_bytes;
      reg          skid_eop;
      reg          skid_err;

      assign overrun[c] = skid_valid && mine_second;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dat_valid[c] <= 1'b0;
          skid_valid   <= 1'b0;
        end else begin
          dat_valid[c] <= skid_valid || mine_first;
          skid_valid   <= skid_valid ? mine_first : mine_second;
        end
      end

      always @(posedge clk) begin
        if (skid_valid) begin
          dat_data[c*512+:512] <= skid_data;
          dat_bytes[c*7+:7]    <= skid_bytes;
          dat_eop[c]           <= skid_eop;
          dat_err[c]           <= skid_err;
          skid_data            <= merged;
          skid_bytes           <= first_bytes;
          skid_eop             <= first_eop;
          skid_err             <= first_err;
        end else begin
          dat_data[c*512+:512] <= merged;
          dat_bytes[c*7+:7]    <= first_bytes;
          dat_eop[c]           <= first_eop;
          dat_err[c]           <= first_err;
          skid_data            <= s4_data;
          skid_bytes           <= second_bytes;
          skid_eop             <= 1'b1;
          skid_err             <= s4_err;
        end
      end
    end
  endgenerate

endmodule

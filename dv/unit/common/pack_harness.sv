module pack_harness #(
    parameter int IN_BYTES  = 32,
    parameter int OUT_BYTES = 32,
    parameter int PACKETS   = 400
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int InCntW = $clog2(IN_BYTES + 1);
  localparam int OutCntW = $clog2(OUT_BYTES + 1);

  typedef struct {
    byte unsigned data[$];
    bit           last;
  } word_t;

  logic                    in_valid;
  logic                    in_ready;
  logic  [ IN_BYTES*8-1:0] in_data;
  logic  [     InCntW-1:0] in_bytes;
  logic                    in_last;
  logic                    out_valid;
  logic                    out_ready;
  logic  [OUT_BYTES*8-1:0] out_data;
  logic  [    OutCntW-1:0] out_bytes;
  logic                    out_last;
  word_t                   expect_words[$];
  int                      out_percent;
  int                      taken;
  int                      stalls;

  en_pack #(
      .IN_BYTES (IN_BYTES),
      .OUT_BYTES(OUT_BYTES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .in_bytes (in_bytes),
      .in_last  (in_last),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_bytes(out_bytes),
      .out_last (out_last)
  );

  // expected words of one packet
  task automatic expect_packet(input byte unsigned bytes_in[$], input bit empty_close);
    word_t word;
    int    total;
    total = bytes_in.size();
    for (int start = 0; start < total; start += OUT_BYTES) begin
      word.data.delete();
      for (int i = start; i < total && i < start + OUT_BYTES; i++) word.data.push_back(bytes_in[i]);
      word.last = (start + OUT_BYTES >= total) && !(empty_close && total % OUT_BYTES == 0);
      expect_words.push_back(word);
    end
    if (total == 0 || (empty_close && total % OUT_BYTES == 0)) begin
      word.data.delete();
      word.last = 1'b1;
      expect_words.push_back(word);
    end
  endtask

  // checker of the output side
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (expect_words.size() == 0) begin
          errors++;
          $error("pack %0d/%0d: unexpected word", IN_BYTES, OUT_BYTES);
        end else begin
          word_t word;
          word = expect_words.pop_front();
          if (out_bytes != word.data.size() || out_last != word.last) begin
            errors++;
            if (errors < 10)
              $error(
                  "pack %0d/%0d: bytes %0d last %b expected %0d %b",
                  IN_BYTES,
                  OUT_BYTES,
                  out_bytes,
                  out_last,
                  word.data.size(),
                  word.last
              );
          end
          for (int lane = 0; lane < OUT_BYTES; lane++) begin
            byte unsigned want;
            want = (lane < word.data.size()) ? word.data[lane] : 8'd0;
            if (out_data[lane*8+:8] !== want) begin
              errors++;
              if (errors < 10)
                $error(
                    "pack %0d/%0d: lane %0d %h expected %h",
                    IN_BYTES,
                    OUT_BYTES,
                    lane,
                    out_data[lane*8+:8],
                    want
                );
              break;
            end
          end
        end
      end
      if (in_valid && !in_ready) stalls++;
    end
  end

  always @(negedge clk) out_ready = ($urandom_range(99) < out_percent);

  // one input beat, held until taken
  task automatic send(input byte unsigned beat[$], input bit last, input int gap_percent);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    in_valid = 1'b1;
    in_last  = last;
    in_bytes = InCntW'(beat.size());
    for (int lane = 0; lane < IN_BYTES; lane++)
      in_data[lane*8+:8] = (lane < beat.size()) ? beat[lane] : 8'($urandom);
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    taken++;
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // build the beats and the expected words first, then send
  task automatic packet(input int length, input int full_percent, input int gap_percent);
    byte unsigned bytes_all   [$];
    int           counts      [$];
    int           left;
    int           offset;
    bit           empty_close;
    left        = length;
    empty_close = (length == 0) || ($urandom_range(9) == 0);
    while (left > 0) begin
      int count;
      count = ($urandom_range(99) < full_percent) ? IN_BYTES : $urandom_range(IN_BYTES);
      if (count > left) count = left;
      counts.push_back(count);
      left -= count;
    end
    if (empty_close) counts.push_back(0);
    for (int i = 0; i < length; i++) bytes_all.push_back(8'($urandom));
    expect_packet(bytes_all, empty_close && length != 0);
    offset = 0;
    foreach (counts[c]) begin
      byte unsigned beat[$];
      for (int i = 0; i < counts[c]; i++) beat.push_back(bytes_all[offset+i]);
      offset += counts[c];
      send(beat, c == counts.size() - 1, gap_percent);
    end
  endtask

  initial begin
    int lengths[7];
    done        = 1'b0;
    errors      = 0;
    taken       = 0;
    stalls      = 0;
    in_valid    = 1'b0;
    in_last     = 1'b0;
    in_bytes    = '0;
    in_data     = '0;
    out_percent = 100;
    @(posedge rst_n);
    @(negedge clk);

    // directed lengths around word edges
    lengths = '{0, 1, OUT_BYTES - 1, OUT_BYTES, OUT_BYTES + 1, 2 * OUT_BYTES, 3 * OUT_BYTES + 5};
    foreach (lengths[i]) packet(lengths[i], 50, 0);

    // full rate: every beat taken at once while the output is always ready
    stalls = 0;
    for (int p = 0; p < 20; p++) packet($urandom_range(1, 8 * OUT_BYTES), 50, 0);
    if (IN_BYTES <= OUT_BYTES && stalls != 0) begin
      errors++;
      $error("pack %0d/%0d: %0d stalls at full rate", IN_BYTES, OUT_BYTES, stalls);
    end

    // random lengths, gaps and back-pressure
    for (int p = 0; p < PACKETS; p++) begin
      if (p % 50 == 0) out_percent = $urandom_range(20, 100);
      packet($urandom_range(0, 6 * OUT_BYTES), 40, 20);
    end
    out_percent = 100;
    repeat (20) @(negedge clk);
    if (expect_words.size() != 0) begin
      errors++;
      $error("pack %0d/%0d: %0d words missing", IN_BYTES, OUT_BYTES, expect_words.size());
    end
    done = 1'b1;
  end

endmodule

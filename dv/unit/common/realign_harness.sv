module realign_harness #(
    parameter int BEAT_BYTES = 64,
    parameter int PACKETS    = 400
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int OffW = $clog2(BEAT_BYTES);

  typedef struct {
    byte unsigned data[$];
    bit           last;
  } word_t;

  logic                     in_valid;
  logic                     in_ready;
  logic  [BEAT_BYTES*8-1:0] in_data;
  logic  [        OffW-1:0] in_offset;
  logic                     in_last;
  logic  [          OffW:0] in_end;
  logic                     out_valid;
  logic                     out_ready;
  logic  [BEAT_BYTES*8-1:0] out_data;
  logic  [          OffW:0] out_bytes;
  logic                     out_last;
  word_t                    expect_words[$];
  int                       out_percent;
  int                       stalls;
  int                       beats_in;
  int                       beats_out;

  en_realign #(
      .BEAT_BYTES(BEAT_BYTES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .in_offset(in_offset),
      .in_last  (in_last),
      .in_end   (in_end),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_bytes(out_bytes),
      .out_last (out_last)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        beats_out++;
        if (expect_words.size() == 0) begin
          errors++;
          $error("realign %0d: unexpected beat", BEAT_BYTES);
        end else begin
          word_t word;
          word = expect_words.pop_front();
          if (out_bytes != word.data.size() || out_last != word.last) begin
            errors++;
            if (errors < 10)
              $error(
                  "realign %0d: bytes %0d last %b expected %0d %b",
                  BEAT_BYTES,
                  out_bytes,
                  out_last,
                  word.data.size(),
                  word.last
              );
          end
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            byte unsigned want;
            want = (lane < word.data.size()) ? word.data[lane] : 8'd0;
            if (out_data[lane*8+:8] !== want) begin
              errors++;
              if (errors < 10)
                $error(
                    "realign %0d: lane %0d %h expected %h",
                    BEAT_BYTES,
                    lane,
                    out_data[lane*8+:8],
                    want
                );
              break;
            end
          end
        end
      end
      if (in_valid && in_ready) beats_in++;
      if (in_valid && !in_ready) stalls++;
    end
  end

  always @(negedge clk) out_ready = ($urandom_range(99) < out_percent);

  // payload at any starting lane, garbage around it; expected beats queued before sending
  task automatic packet(input int offset, input int length, input int gap_percent);
    byte unsigned payload[$];
    int           span;
    int           beats;
    word_t        word;
    for (int i = 0; i < length; i++) payload.push_back(8'($urandom));
    for (int start = 0; start < length; start += BEAT_BYTES) begin
      word.data.delete();
      for (int i = start; i < length && i < start + BEAT_BYTES; i++)
      word.data.push_back(payload[i]);
      word.last = (start + BEAT_BYTES >= length);
      expect_words.push_back(word);
    end
    span  = offset + length;
    beats = (span + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid  = 1'b1;
      in_offset = (beat == 0) ? OffW'(offset) : OffW'($urandom);
      in_last   = (beat == beats - 1);
      in_end    = in_last ? (OffW + 1)'(span - beat * BEAT_BYTES) : (OffW + 1)'($urandom);
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        int index;
        index = beat * BEAT_BYTES + lane - offset;
        in_data[lane*8+:8] = (index >= 0 && index < length) ? payload[index] : 8'($urandom);
      end
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  initial begin
    int start_in;
    int start_out;
    done        = 1'b0;
    errors      = 0;
    stalls      = 0;
    beats_in    = 0;
    beats_out   = 0;
    in_valid    = 1'b0;
    in_last     = 1'b0;
    in_offset   = '0;
    in_end      = '0;
    in_data     = '0;
    out_percent = 100;
    @(posedge rst_n);
    @(negedge clk);

    // every offset with lengths at the beat edges
    for (int offset = 0; offset < BEAT_BYTES; offset++) begin
      packet(offset, 1, 0);
      packet(offset, BEAT_BYTES - offset, 0);
      packet(offset, BEAT_BYTES, 0);
      packet(offset, 2 * BEAT_BYTES - offset + 1, 0);
      packet(offset, 3 * BEAT_BYTES, 0);
    end

    // back to back at full rate: no stalls and no more beats out than in
    repeat (4) @(negedge clk);
    stalls    = 0;
    start_in  = beats_in;
    start_out = beats_out;
    for (int p = 0; p < 50; p++)
    packet($urandom_range(BEAT_BYTES - 1), $urandom_range(1, 6 * BEAT_BYTES), 0);
    repeat (4) @(negedge clk);
    if (stalls != 0 || beats_out - start_out > beats_in - start_in) begin
      errors++;
      $error("realign %0d: %0d stalls, %0d beats in, %0d out", BEAT_BYTES, stalls,
             beats_in - start_in, beats_out - start_out);
    end

    // random with gaps and back-pressure
    for (int p = 0; p < PACKETS; p++) begin
      if (p % 50 == 0) out_percent = $urandom_range(20, 100);
      packet($urandom_range(BEAT_BYTES - 1), $urandom_range(1, 5 * BEAT_BYTES), 20);
    end
    out_percent = 100;
    repeat (20) @(negedge clk);
    if (expect_words.size() != 0) begin
      errors++;
      $error("realign %0d: %0d beats missing", BEAT_BYTES, expect_words.size());
    end
    done = 1'b1;
  end

endmodule

module en_dma_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  localparam longint unsigned SlvBase = 64'h6000_0000;
  localparam longint unsigned DecBase = 64'h7000_0000;
  localparam longint unsigned ErrSize = 64'h1000_0000;
  localparam int MaxOutstanding = 64;

  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int              beats;
    int              beat;
    longint          due;
    logic [1:0]      resp;
  } burst_t;

  // knobs, set from plusargs by the testbench
  int lat_min = 10;
  int lat_max = 60;
  int ar_stall_pct = 20;
  int aw_stall_pct = 20;
  int w_stall_pct = 20;
  int r_gap_pct = 20;
  int b_gap_pct = 20;

  // counters for the testbench
  longint cycle = 0;
  int reads_out = 0;
  int writes_out = 0;
  int reads_max = 0;
  int writes_max = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  longint r_first = -1;
  longint r_last = 0;
  longint w_first = -1;
  longint w_last = 0;
  int errors = 0;
  int debug = 0;

  byte unsigned mem[longint unsigned];
  int owner[longint unsigned];

  burst_t rq[16][$];
  burst_t aq[$];
  burst_t bq[16][$];

  function automatic byte unsigned pattern(longint unsigned a);
    longint unsigned x;
    x = a ^ (a >> 29) ^ 64'h5DEE_CE66_D1CE_4E5B;
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 31);
    x = x * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 29);
    return x[7:0];
  endfunction

  function automatic byte unsigned peek(longint unsigned a);
    if (mem.exists(a)) return mem[a];
    return pattern(a);
  endfunction

  function automatic logic [1:0] resp_of(longint unsigned a);
    if (a >= SlvBase && a < SlvBase + ErrSize) return 2'b10;
    if (a >= DecBase && a < DecBase + ErrSize) return 2'b11;
    return 2'b00;
  endfunction

  function automatic bit in_error(longint unsigned a, longint unsigned len);
    return (resp_of(a) != 2'b00) || (resp_of(a + len - 1) != 2'b00);
  endfunction

  function automatic void claim(longint unsigned a, int len, int client);
    for (int i = 0; i < len; i++) owner[a+i] = client;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("axi memory: %s", what);
  endfunction

  function automatic void check_burst(string kind, longint unsigned a, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len > 15) fail($sformatf("%s burst of %0d beats", kind, len + 1));
    if (size != 3'd6) fail($sformatf("%s size %0d", kind, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", kind, burst));
    if (a[5:0] != 0) fail($sformatf("%s address %h not beat aligned", kind, a));
    if ((a & 64'hFFF) + (longint'(len) + 1) * 64 > 4096)
      fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", kind, a, len + 1));
  endfunction

  function automatic int pick(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  burst_t r_cur;
  bit     r_busy;
  burst_t b_cur;
  bit     b_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      rvalid  <= 0;
      bvalid  <= 0;
      r_busy = 0;
      b_busy = 0;
      for (int i = 0; i < 16; i++) begin
        rq[i].delete();
        bq[i].delete();
      end
      aq.delete();
      reads_out  = 0;
      writes_out = 0;
    end else begin
      cycle++;

      // read addresses
      if (arvalid && arready) begin
        burst_t b;
        check_burst("read", araddr, arlen, arsize, arburst);
        b.id    = arid;
        b.addr  = araddr;
        b.beats = arlen + 1;
        b.beat  = 0;
        b.due   = cycle + $urandom_range(lat_max, lat_min);
        b.resp  = 0;
        rq[arid].push_back(b);
        if (debug) $display("%0d: ar id %0d addr %h len %0d", cycle, arid, araddr, arlen);
        reads_out++;
        if (reads_out > reads_max) reads_max = reads_out;
        if (reads_out > MaxOutstanding) fail($sformatf("%0d reads outstanding", reads_out));
      end

      // read data, a random id among those due, beats interleaved
      if (rvalid && !rready) fail("rready low");
      if (rvalid && rready) begin
        r_beats++;
        if (r_first < 0) r_first = cycle;
        r_last = cycle;
        rq[r_cur.id][0].beat++;
        if (rq[r_cur.id][0].beat == rq[r_cur.id][0].beats) begin
          void'(rq[r_cur.id].pop_front());
          reads_out--;
        end
        rvalid <= 0;
      end
      if (!(rvalid && !rready)) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < 16; i++) begin
          if (rq[i].size() != 0 && rq[i][0].due <= cycle) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && !pick(r_gap_pct)) begin
          int id;
          longint unsigned a;
          logic [511:0] d;
          id = ready_ids[$urandom_range(ready_ids.size()-1)];
          r_cur = rq[id][0];
          a = r_cur.addr + 64 * r_cur.beat;
          for (int i = 0; i < 64; i++) d[i*8+:8] = peek(a + i);
          rvalid <= 1;
          rid    <= id[3:0];
          rresp  <= resp_of(a);
          rdata  <= (resp_of(a) != 0) ? {16{32'hDEAD_BEEF}} : d;
          rlast  <= (r_cur.beat == r_cur.beats - 1);
        end
      end
      arready <= !pick(ar_stall_pct);

      // write addresses and data
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awaddr, awlen, awsize, awburst);
        b.id    = awid;
        b.addr  = awaddr;
        b.beats = awlen + 1;
        b.beat  = 0;
        b.resp  = 0;
        b.due   = 0;
        aq.push_back(b);
        if (debug) $display("%0d: aw id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
        writes_out++;
        if (writes_out > writes_max) writes_max = writes_out;
        if (writes_out > MaxOutstanding) fail($sformatf("%0d writes outstanding", writes_out));
      end
      if (wvalid && wready) begin
        w_beats++;
        if (w_first < 0) w_first = cycle;
        w_last = cycle;
        if (aq.size() == 0) begin
          fail("w beat without an address");
        end else begin
          longint unsigned a;
          a = aq[0].addr + 64 * aq[0].beat;
          if (debug)
            $display(
                "%0d: w id %0d addr %h strb %h last %0d data %h",
                cycle,
                aq[0].id,
                a,
                wstrb,
                wlast,
                wdata
            );
          if (resp_of(a) != 0) begin
            aq[0].resp = resp_of(a);
          end else begin
            for (int i = 0; i < 64; i++) begin
              if (wstrb[i]) begin
                if (!owner.exists(a + i) || owner[a+i] != int'(aq[0].id))
                  fail($sformatf("write to %h by id %0d outside its commands", a + i, aq[0].id));
                mem[a+i] = wdata[i*8+:8];
              end
            end
          end
          aq[0].beat++;
          if (wlast != (aq[0].beat == aq[0].beats))
            fail($sformatf("wlast %0d at beat %0d of %0d", wlast, aq[0].beat, aq[0].beats));
          if (aq[0].beat == aq[0].beats) begin
            burst_t b;
            b = aq.pop_front();
            b.due = cycle + $urandom_range(lat_max / 2, 1);
            bq[b.id].push_back(b);
          end
        end
      end
      awready <= !pick(aw_stall_pct);
      wready  <= !pick(w_stall_pct);

      // write responses
      if (bvalid && !bready) fail("bready low");
      if (bvalid && bready) begin
        void'(bq[b_cur.id].pop_front());
        writes_out--;
        bvalid <= 0;
      end
      if (!(bvalid && !bready)) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < 16; i++) begin
          if (bq[i].size() != 0 && bq[i][0].due <= cycle) ready_ids.push_back(i);
        end
        if (ready_ids.size() != 0 && !pick(b_gap_pct)) begin
          int id;
          id = ready_ids[$urandom_range(ready_ids.size()-1)];
          b_cur = bq[id][0];
          bvalid <= 1;
          bid    <= id[3:0];
          bresp  <= b_cur.resp;
          if (debug) $display("%0d: b id %0d addr %h resp %0d", cycle, id, b_cur.addr, b_cur.resp);
        end
      end
    end
  end

endmodule

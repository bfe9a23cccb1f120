// behavioural model: queues and counters change in place inside the clock edge, and line
// addresses ignore their low six bits
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
module tb_axi_mem #(
    parameter int LATENCY = 120,
    parameter int MAX_OUTSTANDING = 64,
    parameter int MAX_ERRORS = 32
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awlock,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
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
    input  logic         arlock,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  typedef struct {
    logic [63:0] addr;
    int          beats;
    int          done;
    longint      due;
    logic [1:0]  resp;
  } burst_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int          beats;
    int          done;
    logic [1:0]  resp;
  } wburst_t;

  typedef struct {
    logic [63:0] low;
    logic [63:0] high;
    bit          write;
    logic [1:0]  resp;
  } range_t;

  typedef struct {
    logic [63:0] low;
    logic [63:0] high;
    int          shortest;
    int          longest;
  } timed_t;

  // storage, one entry per 64-byte line, and a count of the writes into it
  logic [511:0] lines[logic [57:0]];
  longint generation = 0;

  // settings, changed by the testbench
  int ready_pct = 0;
  int latency = LATENCY;
  int jitter = 0;
  range_t errors[$];
  timed_t timed[$];
  logic [63:0] slow_low = 0;
  logic [63:0] slow_high = 0;
  int slow_extra = 0;

  // state
  longint cycle = 0;
  burst_t rd_q[16][$];
  burst_t b_q[16][$];
  wburst_t aw_q[$];
  int rd_outstanding = 0;
  int wr_outstanding = 0;
  int b_pending = 0;
  int rd_peak = 0;
  int wr_peak = 0;
  int r_id = 0;
  int b_id = 0;
  int settle = 0;

  // statistics and protocol faults
  int faults = 0;
  longint rd_bursts = 0;
  longint wr_bursts = 0;
  longint rd_beats = 0;
  longint wr_beats = 0;
  longint rd_stall = 0;
  longint w_gaps = 0;
  longint rd_id_beats[16] = '{default: 0};

  function automatic void fault(string text);
    faults++;
    if (faults <= MAX_ERRORS) $error("axi memory: %s", text);
  endfunction

  // host-side access
  function automatic logic [7:0] peek(logic [63:0] addr);
    logic [511:0] line;
    if (!lines.exists(addr[63:6])) return 8'h00;
    line = lines[addr[63:6]];
    return line[8*addr[5:0]+:8];
  endfunction

  function automatic void poke(logic [63:0] addr, logic [7:0] value);
    logic [511:0] line;
    generation++;
    line = lines.exists(addr[63:6]) ? lines[addr[63:6]] : '0;
    line[8*addr[5:0]+:8] = value;
    lines[addr[63:6]] = line;
  endfunction

  function automatic logic [511:0] read_line(logic [63:0] addr);
    return lines.exists(addr[63:6]) ? lines[addr[63:6]] : '0;
  endfunction

  function automatic void write_line(logic [63:0] addr, logic [63:0] mask, logic [511:0] data);
    logic [511:0] line;
    generation++;
    if (mask === '1) begin
      lines[addr[63:6]] = data;
      return;
    end
    line = lines.exists(addr[63:6]) ? lines[addr[63:6]] : '0;
    for (int b = 0; b < 64; b++) if (mask[b]) line[8*b+:8] = data[8*b+:8];
    lines[addr[63:6]] = line;
  endfunction

  function automatic void clear();
    generation++;
    lines.delete();
  endfunction

  function automatic void add_error(logic [63:0] low, logic [63:0] high, bit write,
                                    logic [1:0] resp);
    range_t r;
    r.low   = low;
    r.high  = high;
    r.write = write;
    r.resp  = resp;
    errors.push_back(r);
  endfunction

  function automatic void set_slow(logic [63:0] low, logic [63:0] high, int extra);
    slow_low   = low;
    slow_high  = high;
    slow_extra = extra;
  endfunction

  // bursts that touch the range answer shortest to longest cycles after their handshake, in place
  // of the latency and jitter
  function automatic void add_latency(logic [63:0] low, logic [63:0] high, int shortest,
                                      int longest);
    timed_t t;
    t.low      = low;
    t.high     = high;
    t.shortest = shortest;
    t.longest  = longest;
    timed.push_back(t);
  endfunction

  function automatic int outstanding();
    return rd_outstanding + wr_outstanding;
  endfunction

  // the whole burst answers the response of any error range it touches
  function automatic logic [1:0] burst_resp(logic [63:0] addr, int beats, bit write);
    logic [63:0] last;
    last = addr + 64 * beats;
    foreach (errors[i]) begin
      if (errors[i].write == write && errors[i].low < last && addr < errors[i].high)
        return errors[i].resp;
    end
    return 2'b00;
  endfunction

  function automatic longint due_of(logic [63:0] addr, int beats);
    longint due;
    foreach (timed[i]) begin
      if (addr < timed[i].high && timed[i].low < addr + 64 * beats)
        return cycle + longint'($urandom_range(timed[i].shortest, timed[i].longest));
    end
    due = cycle + longint'(latency);
    if (jitter > 0) due += longint'($urandom_range(0, jitter));
    if (slow_extra > 0 && addr < slow_high && slow_low < addr + 64 * beats)
      due += longint'(slow_extra);
    return due;
  endfunction

  function automatic bit ready_draw();
    return ready_pct == 0 || $urandom_range(0, 99) >= ready_pct;
  endfunction

  function automatic void check_burst(string kind, logic [63:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot);
    if (len > 15) fault($sformatf("%s burst of %0d beats at %h", kind, len + 1, addr));
    if (size != 3'd6) fault($sformatf("%s size %0d at %h", kind, size, addr));
    if (burst != 2'b01) fault($sformatf("%s burst type %0d at %h", kind, burst, addr));
    if (addr[5:0] != 0) fault($sformatf("%s address %h not 64-byte aligned", kind, addr));
    if (int'(addr[11:0]) + 64 * (int'(len) + 1) > 4096)
      fault($sformatf("%s burst of %0d beats at %h crosses 4 KiB", kind, len + 1, addr));
    if (lock != 1'b0 || cache != 4'b0011 || prot != 3'b000)
      fault($sformatf("%s lock %b cache %b prot %b at %h", kind, lock, cache, prot, addr));
  endfunction

  // pick a random id whose oldest response is due
  function automatic int pick(ref burst_t q[16][$], input int pending);
    int ids[16];
    int count;
    if (pending == 0) return -1;
    count = 0;
    for (int i = 0; i < 16; i++) begin
      if (q[i].size() > 0 && q[i][0].due <= cycle) begin
        ids[count] = i;
        count++;
      end
    end
    if (count == 0) return -1;
    return ids[$urandom_range(0, count-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // the fabric resets with the block, so every burst in flight is dropped
      for (int i = 0; i < 16; i++) begin
        rd_q[i].delete();
        b_q[i].delete();
      end
      aw_q.delete();
      rd_outstanding = 0;
      wr_outstanding = 0;
      b_pending = 0;
      settle = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rresp <= '0;
      rdata <= '0;
    end else begin
      cycle++;
      if (settle < 4) settle++;

      // read address
      if (arvalid && arready) begin
        burst_t r;
        check_burst("read", araddr, arlen, arsize, arburst, arlock, arcache, arprot);
        if (rd_outstanding >= MAX_OUTSTANDING)
          fault($sformatf("read burst %h accepted with %0d outstanding", araddr, rd_outstanding));
        r.addr  = {araddr[63:6], 6'd0};
        r.beats = int'(arlen) + 1;
        r.done  = 0;
        r.due   = due_of(r.addr, r.beats);
        r.resp  = burst_resp(r.addr, r.beats, 1'b0);
        rd_q[arid].push_back(r);
        rd_outstanding++;
        rd_bursts++;
        rd_id_beats[arid] += longint'(arlen) + 1;
        if (rd_outstanding > rd_peak) rd_peak = rd_outstanding;
      end

      // write address
      if (awvalid && awready) begin
        wburst_t w;
        check_burst("write", awaddr, awlen, awsize, awburst, awlock, awcache, awprot);
        if (wr_outstanding >= MAX_OUTSTANDING)
          fault($sformatf("write burst %h accepted with %0d outstanding", awaddr, wr_outstanding));
        w.id = awid;
        w.addr = {awaddr[63:6], 6'd0};
        w.beats = int'(awlen) + 1;
        w.done = 0;
        w.resp = burst_resp(w.addr, w.beats, 1'b1);
        aw_q.push_back(w);
        wr_outstanding++;
        wr_bursts++;
        if (wr_outstanding > wr_peak) wr_peak = wr_outstanding;
      end

      // write data, written through unless the burst answers an error
      if (wvalid && wready) begin
        wr_beats++;
        if (aw_q.size() == 0) begin
          fault("write beat without its address");
        end else begin
          if (aw_q[0].resp == 2'b00) write_line(aw_q[0].addr + 64 * aw_q[0].done, wstrb, wdata);
          aw_q[0].done++;
          if (wlast != (aw_q[0].done == aw_q[0].beats))
            fault($sformatf(
                  "wlast %0d on beat %0d of %0d at %h",
                  wlast,
                  aw_q[0].done,
                  aw_q[0].beats,
                  aw_q[0].addr
                  ));
          if (aw_q[0].done == aw_q[0].beats) begin
            burst_t b;
            b.addr  = aw_q[0].addr;
            b.beats = aw_q[0].beats;
            b.done  = 0;
            b.due   = due_of(b.addr, b.beats);
            b.resp  = aw_q[0].resp;
            b_q[aw_q[0].id].push_back(b);
            b_pending++;
            void'(aw_q.pop_front());
          end
        end
      end else if (!wvalid && aw_q.size() > 0 && aw_q[0].done > 0) begin
        w_gaps++;
      end

      // write response
      if (bvalid && !bready && settle >= 4) fault("bready low while out of reset");
      if (!bvalid || bready) begin
        if (bvalid) begin
          void'(b_q[b_id].pop_front());
          b_pending--;
          wr_outstanding--;
        end
        b_id = pick(b_q, b_pending);
        if (b_id >= 0) begin
          bvalid <= 1'b1;
          bid <= b_id[3:0];
          bresp <= b_q[b_id][0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // read data, beats of different ids interleaved
      if (rvalid && !rready) begin
        rd_stall++;
        if (settle >= 4) fault("rready low while out of reset");
      end
      if (!rvalid || rready) begin
        if (rvalid) begin
          rd_beats++;
          rd_q[r_id][0].done++;
          if (rd_q[r_id][0].done == rd_q[r_id][0].beats) begin
            void'(rd_q[r_id].pop_front());
            rd_outstanding--;
          end
        end
        r_id = pick(rd_q, rd_outstanding);
        if (r_id >= 0) begin
          burst_t r;
          r = rd_q[r_id][0];
          rvalid <= 1'b1;
          rid <= r_id[3:0];
          rresp <= r.resp;
          rlast <= (r.done + 1 == r.beats);
          rdata <= (r.resp == 2'b00) ? read_line(r.addr + 64 * r.done) : '0;
        end else begin
          rvalid <= 1'b0;
          rlast  <= 1'b0;
        end
      end

      awready <= ready_draw();
      wready  <= ready_draw();
      arready <= ready_draw();
    end
  end

endmodule

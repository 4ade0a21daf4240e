// =============================================================================
// ak_tb_axi.svh : AXI4 subordinate memory with latency and errors
// =============================================================================

typedef struct {
  bit [3:0]  id;
  bit [31:0] addr;
  bit [7:0]  len;
  bit [1:0]  resp;
  longint    due;
  int        beat;
} axi_burst_t;

class ak_axi_mem;

  virtual ak_axi_if vif;

  // Backing store, one entry per 16-byte beat address
  bit [127:0] mem[bit [27:0]];

  // Knobs
  int         ready_pct;
  int         start_pct;
  int         interleave_pct;
  int         latency_min;
  int         latency_max;
  int         error_pct;
  bit [31:0]  error_lo;
  bit [31:0]  error_hi;
  bit [1:0]   error_resp;

  // IDs whose responses are held back, and error injection on the n-th
  // burst of a channel counted from now (0 is the next one, -1 is off)
  bit [15:0]  hold_ids;
  int         error_ar_at;
  int         error_aw_at;
  bit [1:0]   error_at_resp;

  // Accepted bursts in order, for checks of the burst split
  axi_burst_t ar_log[$];
  axi_burst_t aw_log[$];
  bit         keep_log;

  // Counts
  int unsigned reads;
  int unsigned writes;
  int unsigned read_beats;
  int unsigned write_beats;
  int unsigned error_responses;

  axi_burst_t aw_queue[$];
  axi_burst_t b_queue[$];
  axi_burst_t r_queue[$];
  int         r_active;
  longint     now;
  int         max_reads_open;

  function new(virtual ak_axi_if vif, int ready_pct, int latency_min, int latency_max,
               int error_pct);
    this.vif         = vif;
    this.ready_pct   = ready_pct;
    this.start_pct   = 80;
    this.latency_min = latency_min;
    this.latency_max = latency_max;
    this.error_pct   = error_pct;
    this.error_lo    = 32'hffff_ffff;
    this.error_hi    = 32'h0;
    this.error_resp  = 2'b10;
    this.r_active    = -1;
    this.error_ar_at = -1;
    this.error_aw_at = -1;
    this.error_at_resp = 2'b11;
  endfunction

  // Read bursts accepted and not yet answered in full
  function int reads_open();
    return r_queue.size();
  endfunction

  function int writes_open();
    return aw_queue.size() + b_queue.size();
  endfunction

  // Addresses in [lo, hi] answer with resp (SLVERR 2'b10, DECERR 2'b11)
  function void set_error_window(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp);
    error_lo   = lo;
    error_hi   = hi;
    error_resp = resp;
  endfunction

  function void init();
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bid     = '0;
    vif.bresp   = '0;
    vif.arready = 1'b0;
    vif.rvalid  = 1'b0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 1'b0;
  endfunction

  function void flush();
    aw_queue.delete();
    b_queue.delete();
    r_queue.delete();
    r_active = -1;
    hold_ids = '0;
  endfunction

  // The oldest entry of a queue that is due, whose ID is not held and has no
  // older entry in the queue, so that IDs overtake each other and never
  // themselves
  function int pick_due(ref axi_burst_t queue[$], input int skip_id = -1);
    for (int n = 0; n < queue.size(); n++) begin
      bit older_same_id = 0;
      for (int k = 0; k < n; k++) begin
        if (queue[k].id == queue[n].id) older_same_id = 1;
      end
      if (!older_same_id && !hold_ids[queue[n].id] && queue[n].due <= now &&
          int'(queue[n].id) != skip_id && chance(start_pct)) return n;
    end
    return -1;
  endfunction

  function bit [127:0] read_beat(bit [31:0] addr);
    bit [27:0] key = addr[31:4];
    if (mem.exists(key)) return mem[key];
    return {4{addr[31:4], 4'h0}};
  endfunction

  function void write_beat(bit [31:0] addr, bit [127:0] data, bit [15:0] strobe);
    bit [127:0] word = read_beat(addr);
    for (int n = 0; n < 16; n++) begin
      if (strobe[n]) word[8*n+:8] = data[8*n+:8];
    end
    mem[addr[31:4]] = word;
  endfunction

  function bit [1:0] pick_resp(bit [31:0] addr);
    if (addr >= error_lo && addr <= error_hi) return error_resp;
    if (error_pct > 0 && $urandom_range(99) < error_pct) return $urandom_range(1) == 1 ? 2'b10 : 2'b11;
    return 2'b00;
  endfunction

  function longint due_time();
    return now + longint'($urandom_range(latency_max, latency_min));
  endfunction

  function bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  // One loop for all channels. Ready and valid values driven after an edge
  // are the ones the next edge samples, so they are kept in the *_now bits.
  task run();
    bit        awready_now;
    bit        wready_now;
    bit        arready_now;
    bit        bvalid_now;
    bit        rvalid_now;
    axi_burst_t burst;
    int        pick;
    bit        r_hold;
    int        b_pick;

    awready_now = 0;
    wready_now  = 0;
    arready_now = 0;
    bvalid_now  = 0;
    rvalid_now  = 0;
    b_pick      = -1;
    forever begin
      @(vif.cb);
      now++;

      if (!vif.cb.rst_n) begin
        flush();
        b_pick      = -1;
        awready_now = 0;
        wready_now  = 0;
        arready_now = 0;
        bvalid_now  = 0;
        rvalid_now  = 0;
        vif.cb.awready <= 1'b0;
        vif.cb.wready  <= 1'b0;
        vif.cb.arready <= 1'b0;
        vif.cb.bvalid  <= 1'b0;
        vif.cb.rvalid  <= 1'b0;
        vif.cb.rlast   <= 1'b0;
        continue;
      end

      // Write address
      if (vif.cb.awvalid && awready_now) begin
        burst.id   = vif.cb.awid;
        burst.addr = vif.cb.awaddr;
        burst.len  = vif.cb.awlen;
        burst.resp = pick_resp(vif.cb.awaddr);
        if (error_aw_at == 0) burst.resp = error_at_resp;
        if (error_aw_at >= 0) error_aw_at--;
        burst.beat = 0;
        burst.due  = 0;
        aw_queue.push_back(burst);
        if (keep_log) aw_log.push_back(burst);
      end

      // Write data; a beat that arrives ahead of its address waits in wready
      if (vif.cb.wvalid && wready_now) begin
        if (aw_queue.size() == 0) begin
          ak_tb_log::error("axi: W beat taken with no write address");
        end else begin
          bit [31:0] addr = aw_queue[0].addr + 32'(16 * aw_queue[0].beat);
          if (aw_queue[0].resp == 2'b00) write_beat(addr, vif.cb.wdata, vif.cb.wstrb);
          write_beats++;
          if (vif.cb.wlast != (aw_queue[0].beat == int'(aw_queue[0].len))) begin
            ak_tb_log::error($sformatf("axi: wlast %0d on beat %0d of a %0d-beat burst",
                                       vif.cb.wlast, aw_queue[0].beat, aw_queue[0].len + 1));
          end
          aw_queue[0].beat++;
          if (vif.cb.wlast) begin
            burst = aw_queue.pop_front();
            burst.due = due_time();
            b_queue.push_back(burst);
            writes++;
          end
        end
      end

      // Write response
      if (bvalid_now && vif.cb.bready) begin
        burst = b_queue[b_pick];
        b_queue.delete(b_pick);
        b_pick = -1;
        if (burst.resp != 2'b00) error_responses++;
      end

      // Read address
      if (vif.cb.arvalid && arready_now) begin
        burst.id   = vif.cb.arid;
        burst.addr = vif.cb.araddr;
        burst.len  = vif.cb.arlen;
        burst.resp = pick_resp(vif.cb.araddr);
        if (error_ar_at == 0) burst.resp = error_at_resp;
        if (error_ar_at >= 0) error_ar_at--;
        burst.beat = 0;
        burst.due  = due_time();
        r_queue.push_back(burst);
        if (keep_log) ar_log.push_back(burst);
        if (r_queue.size() > max_reads_open) max_reads_open = r_queue.size();
        reads++;
      end

      // Read data; a beat not taken stays on the bus
      r_hold = rvalid_now && !vif.cb.rready;
      if (rvalid_now && vif.cb.rready) begin
        read_beats++;
        if (r_queue[r_active].beat == int'(r_queue[r_active].len)) begin
          if (r_queue[r_active].resp != 2'b00) error_responses++;
          r_queue.delete(r_active);
          r_active = -1;
        end else begin
          r_queue[r_active].beat++;
        end
      end

      // Next cycle's outputs
      awready_now = chance(ready_pct);
      wready_now  = chance(ready_pct) && aw_queue.size() > 0;
      arready_now = chance(ready_pct);

      // A response offered stays on the bus until taken
      if (b_pick < 0) b_pick = pick_due(b_queue);
      bvalid_now = b_pick >= 0;
      vif.cb.bvalid <= bvalid_now;
      if (bvalid_now) begin
        vif.cb.bid   <= b_queue[b_pick].id;
        vif.cb.bresp <= b_queue[b_pick].resp;
      end

      // A new read burst may overtake older ones of other IDs, never its own,
      // and read data of different IDs may interleave beat by beat
      if (r_active >= 0 && !r_hold && interleave_pct > 0 && chance(interleave_pct)) begin
        int other;
        other = pick_due(r_queue, int'(r_queue[r_active].id));
        if (other >= 0) r_active = other;
      end
      if (r_active < 0) r_active = pick_due(r_queue);
      pick = r_active;
      rvalid_now = pick >= 0 && (r_hold || chance(ready_pct + (100 - ready_pct) / 2));
      vif.cb.rvalid <= rvalid_now;
      if (pick >= 0) begin
        bit [31:0] addr = r_queue[pick].addr + 32'(16 * r_queue[pick].beat);
        vif.cb.rid   <= r_queue[pick].id;
        vif.cb.rdata <= read_beat(addr);
        vif.cb.rresp <= r_queue[pick].resp;
        vif.cb.rlast <= r_queue[pick].beat == int'(r_queue[pick].len);
      end else begin
        vif.cb.rlast <= 1'b0;
      end

      vif.cb.awready <= awready_now;
      vif.cb.wready  <= wready_now;
      vif.cb.arready <= arready_now;
    end
  endtask

  function string text();
    return $sformatf("axi: %0d reads (%0d beats), %0d writes (%0d beats), %0d error responses",
                     reads, read_beats, writes, write_beats, error_responses);
  endfunction

endclass

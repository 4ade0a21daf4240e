// =============================================================================
// tb_axi_sub.sv : AXI4 subordinate memory model for top-level tests
// =============================================================================

module tb_axi_sub (
    input logic clk,
    input logic rst_n,

    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 31:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 31:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  typedef struct {
    bit [3:0]  id;
    bit [31:0] addr;
    int        len;
    bit [1:0]  resp;
    longint    due;
    int        beat;
  } burst_t;

  // Knobs, set by plusargs or by the test through the hierarchy
  int         ready_pct = 80;
  int         lat_min = 2;
  int         lat_max = 20;
  bit [31:0]  err_lo = 32'hFFFF_FFFF;
  bit [31:0]  err_hi = 32'h0;
  bit [1:0]   err_resp = 2'b11;
  bit [15:0]  hold_ids = '0;

  // Backing store, one entry per 16-byte beat, and counts
  bit [127:0] mem[bit [27:0]];
  int         reads = 0;
  int         reads_by_id[16];
  int         writes = 0;
  int         err_sent = 0;
  int         protocol_errors = 0;

  burst_t     aw_q[$];
  burst_t     b_q[$];
  burst_t     r_q[$];
  int         r_pick = -1;
  int         b_pick = -1;
  longint     now = 0;

  initial begin
    void'($value$plusargs("axi_ready=%d", ready_pct));
    void'($value$plusargs("axi_lat_min=%d", lat_min));
    void'($value$plusargs("axi_lat_max=%d", lat_max));
  end

  function automatic bit [127:0] beat_at(bit [31:0] a);
    if (mem.exists(a[31:4])) return mem[a[31:4]];
    return {4{a[31:4], 4'h0}};
  endfunction

  function automatic bit [31:0] word_at(bit [31:0] a);
    bit [127:0] b = beat_at(a);
    return b[32*a[3:2]+:32];
  endfunction

  function automatic void set_word(bit [31:0] a, bit [31:0] v);
    bit [127:0] b = beat_at(a);
    b[32*a[3:2]+:32] = v;
    mem[a[31:4]] = b;
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit [1:0] resp_of(bit [31:0] a);
    return (a >= err_lo && a <= err_hi) ? err_resp : 2'b00;
  endfunction

  function automatic int pick(ref burst_t q[$]);
    for (int n = 0; n < q.size(); n++) begin
      bit older = 0;
      for (int k = 0; k < n; k++) if (q[k].id == q[n].id) older = 1;
      if (!older && !hold_ids[q[n].id] && q[n].due <= now) return n;
    end
    return -1;
  endfunction

  function automatic int reads_open();
    return r_q.size();
  endfunction

  function automatic int writes_open();
    return aw_q.size() + b_q.size();
  endfunction

  function automatic void protocol_error(string text);
    protocol_errors++;
    $error("axi subordinate: %s", text);
  endfunction

  always @(posedge clk) begin
    burst_t b;
    now++;
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      r_q.delete();
      r_pick = -1;
      b_pick = -1;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        if (awburst !== 2'b01 || awsize !== 3'd4) protocol_error("write burst not INCR of 16 bytes");
        if (int'(awaddr[11:4]) + int'(awlen) > 255) protocol_error("write burst crosses 4 KB");
        b.id   = awid;
        b.addr = awaddr;
        b.len  = int'(awlen) + 1;
        b.resp = resp_of(awaddr);
        b.beat = 0;
        b.due  = 0;
        aw_q.push_back(b);
      end
      if (wvalid && wready && aw_q.size() == 0) begin
        protocol_error("write beat with no write address");
      end else if (wvalid && wready) begin
        bit [127:0] v;
        v = beat_at(aw_q[0].addr + 32'(16 * aw_q[0].beat));
        for (int n = 0; n < 16; n++) if (wstrb[n]) v[8*n+:8] = wdata[8*n+:8];
        if (aw_q[0].resp == 2'b00) mem[aw_q[0].addr[31:4]+28'(aw_q[0].beat)] = v;
        aw_q[0].beat++;
        if (wlast !== (aw_q[0].beat == aw_q[0].len)) protocol_error("WLAST on the wrong beat");
        if (wlast) begin
          b = aw_q.pop_front();
          b.due = now + longint'($urandom_range(lat_max, lat_min));
          b_q.push_back(b);
          writes++;
        end
      end
      if (bvalid && bready) begin
        if (b_q[b_pick].resp != 2'b00) err_sent++;
        b_q.delete(b_pick);
        b_pick = -1;
      end
      if (arvalid && arready) begin
        if (arburst !== 2'b01 || arsize !== 3'd4) protocol_error("read burst not INCR of 16 bytes");
        if (int'(araddr[11:4]) + int'(arlen) > 255) protocol_error("read burst crosses 4 KB");
        b.id   = arid;
        b.addr = araddr;
        b.len  = int'(arlen) + 1;
        b.resp = resp_of(araddr);
        b.beat = 0;
        b.due  = now + longint'($urandom_range(lat_max, lat_min));
        r_q.push_back(b);
        reads++;
        reads_by_id[arid]++;
      end
      if (rvalid && rready) begin
        r_q[r_pick].beat++;
        if (r_q[r_pick].beat == r_q[r_pick].len) begin
          if (r_q[r_pick].resp != 2'b00) err_sent++;
          r_q.delete(r_pick);
          r_pick = -1;
        end
      end

      // Next cycle
      awready <= chance(ready_pct);
      wready  <= chance(ready_pct) && (aw_q.size() != 0);
      arready <= chance(ready_pct);
      if (!(bvalid && !bready)) begin
        if (b_pick < 0) b_pick = pick(b_q);
        bvalid <= (b_pick >= 0) && chance(ready_pct);
        if (b_pick >= 0) begin
          bid   <= b_q[b_pick].id;
          bresp <= b_q[b_pick].resp;
        end
      end
      if (!(rvalid && !rready)) begin
        if (r_pick < 0) r_pick = pick(r_q);
        rvalid <= (r_pick >= 0) && chance(ready_pct);
        if (r_pick >= 0) begin
          rid   <= r_q[r_pick].id;
          rdata <= beat_at(r_q[r_pick].addr + 32'(16 * r_q[r_pick].beat));
          rresp <= r_q[r_pick].resp;
          rlast <= r_q[r_pick].beat + 1 == r_q[r_pick].len;
        end
      end
    end
  end

endmodule

// AXI4 memory slave over a sparse image, with latency, back-pressure, errors and protocol checks
module bnp_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);
  import bnp_tb_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int IDS = 16;

  typedef struct {
    logic [3:0] id;
    addr_t addr;
    int len;
    longint ready_cycle;
    int beat;
    line_t data[$];
    logic [1:0] resp[$];
  } read_burst_t;

  typedef struct {
    logic [3:0] id;
    addr_t addr;
    int len;
    int beats;
    longint ready_cycle;
    logic [1:0] resp;
    line_t data[$];
    logic [63:0] strobe[$];
  } write_burst_t;

  typedef struct {
    addr_t first;
    addr_t last;
    bit on_write;
    logic [1:0] resp;
  } error_range_t;

  // Settings
  bnp_mem_image image = new;
  int latency_min = 1;
  int latency_max = 300;
  int write_latency_min = -1;
  int write_latency_max = -1;
  int backpressure_pct = 0;
  int max_reads = 32;
  int max_writes = 16;
  int max_len = 15;
  bit check_master_rules = 1;
  bit strict = 1;
  error_range_t error_ranges[$];
  longint error_read_beat = 0;
  longint error_write_burst = 0;
  logic [1:0] error_resp = SLVERR;
  // Write responses of bursts that start inside the hold range wait while hold_writes is set.
  // Responses of one ID stay in order, so a held burst also holds the later bursts of its ID.
  bit hold_writes = 0;
  addr_t hold_first = 0;
  addr_t hold_last = 0;
  // ARREADY stays low while ar_closed is set, so read requests gather in the master
  bit ar_closed = 0;
  // Extra latency of every read burst of an ID, on top of the drawn one
  int read_delay[IDS] = '{default: 0};
  // Ready reads are served oldest first, burst by burst, in place of a random ready ID
  // for every beat
  bit read_in_order = 0;
  // Latencies, back-pressure and the order of ready IDs come from this stream alone
  bnp_random stream = new(64'h6D65_6D00_0000_0001);

  // Observations
  longint cycle = 0;
  int reads_outstanding = 0;
  int writes_outstanding = 0;
  int reads_peak = 0;
  int writes_peak = 0;
  longint read_bursts = 0;
  longint write_bursts = 0;
  longint read_beats = 0;
  longint write_beats = 0;
  longint read_stall_cycles = 0;
  longint write_lines_written = 0;
  longint protocol_errors = 0;
  longint error_responses = 0;
  longint read_lengths[IDS][16];
  longint write_lengths[IDS][16];
  longint interleaved_beats = 0;
  longint completed_writes = 0;

  read_burst_t read_queue[IDS][$];
  write_burst_t address_queue[$];
  write_burst_t response_queue[IDS][$];
  write_burst_t data_burst;
  bit data_active = 0;
  int read_id_last = -1;

  // Previous-cycle copies for the handshake-hold rules
  logic ar_held;
  logic aw_held;
  logic w_held;
  logic [56:0] ar_payload;
  logic [56:0] aw_payload;
  logic [576:0] w_payload;

  function automatic void violation(string what);
    protocol_errors++;
    if (strict) $error("AXI memory: %s at cycle %0d", what, cycle);
    else $display("AXI memory: %s at cycle %0d", what, cycle);
  endfunction

  function automatic void clear_counts();
    foreach (read_lengths[id, len]) begin
      read_lengths[id][len] = 0;
      write_lengths[id][len] = 0;
    end
    reads_peak = reads_outstanding;
    writes_peak = writes_outstanding;
    read_bursts = 0;
    write_bursts = 0;
    read_beats = 0;
    write_beats = 0;
  endfunction

  function automatic void add_error_range(addr_t first, addr_t last, bit on_write, logic [1:0] resp);
    error_range_t entry;
    entry.first = first;
    entry.last = last;
    entry.on_write = on_write;
    entry.resp = resp;
    error_ranges.push_back(entry);
  endfunction

  function automatic logic [1:0] range_resp(addr_t addr, bit on_write);
    foreach (error_ranges[index]) begin
      if (error_ranges[index].on_write == on_write && addr >= error_ranges[index].first &&
          addr <= error_ranges[index].last) begin
        return error_ranges[index].resp;
      end
    end
    return OKAY;
  endfunction

  function automatic bit response_held(addr_t addr);
    return hold_writes && addr >= hold_first && addr <= hold_last;
  endfunction

  function automatic longint latency();
    return longint'(stream.range(latency_max, latency_min));
  endfunction

  // Write responses follow the read latency unless their own range is set
  function automatic longint write_latency();
    if (write_latency_min < 0 || write_latency_max < write_latency_min) return latency();
    return longint'(stream.range(write_latency_max, write_latency_min));
  endfunction

  function automatic bit stall();
    return backpressure_pct > 0 && stream.range(99) < backpressure_pct;
  endfunction

  // Burst rules common to both address channels
  function automatic void check_address(string channel, addr_t addr, int len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot);
    addr_t last = addr + addr_t'(64 * (len + 1)) - 1;
    if (len > max_len) violation($sformatf("%s length %0d beats", channel, len + 1));
    if (addr[5:0] != 0) violation($sformatf("%s address %h not 64-byte aligned", channel, addr));
    if ((addr >> 12) != (last >> 12)) violation($sformatf("%s burst at %h crosses 4 KB", channel, addr));
    if (!check_master_rules) return;
    if (size != 3'd6) violation($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) violation($sformatf("%s burst type %0d", channel, burst));
    if (cache != 4'b0011) violation($sformatf("%s cache %b", channel, cache));
    if (prot != 3'b000) violation($sformatf("%s prot %b", channel, prot));
  endfunction

  initial begin
    arready = 0;
    awready = 0;
    wready = 0;
    rvalid = 0;
    bvalid = 0;
    ar_held = 0;
    aw_held = 0;
    w_held = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      foreach (read_queue[id]) read_queue[id].delete();
      foreach (response_queue[id]) response_queue[id].delete();
      address_queue.delete();
      data_active = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      ar_held <= 0;
      aw_held <= 0;
      w_held <= 0;
    end else begin
      service();
    end
  end

  task automatic service();
    // Handshake-hold rules on the master's channels
    if (ar_held && (!arvalid || ar_payload != {arid, araddr, arlen, arsize, arburst})) violation("AR changed before ready");
    if (aw_held && (!awvalid || aw_payload != {awid, awaddr, awlen, awsize, awburst})) violation("AW changed before ready");
    if (w_held && (!wvalid || w_payload != {wdata, wstrb, wlast})) violation("W changed before ready");
    if ($isunknown({arvalid, awvalid, wvalid, rready, bready})) violation("unknown valid or ready");
    ar_held <= arvalid && !arready;
    aw_held <= awvalid && !awready;
    w_held <= wvalid && !wready;
    ar_payload <= {arid, araddr, arlen, arsize, arburst};
    aw_payload <= {awid, awaddr, awlen, awsize, awburst};
    w_payload <= {wdata, wstrb, wlast};

    // Read address
    if (arvalid && arready) begin
      read_burst_t burst;
      burst.id = arid;
      burst.addr = addr_t'(araddr);
      burst.len = int'(arlen);
      burst.ready_cycle = cycle + latency() + longint'(read_delay[arid]);
      burst.beat = 0;
      check_address("AR", burst.addr, burst.len, arsize, arburst, arcache, arprot);
      for (int beat = 0; beat <= burst.len; beat++) begin
        addr_t addr = burst.addr + addr_t'(64 * beat);
        logic [1:0] resp = range_resp(addr, 0);
        read_beats++;
        if (error_read_beat != 0 && read_beats == error_read_beat) resp = error_resp;
        burst.data.push_back(image.get_line(addr >> 6));
        burst.resp.push_back(resp);
      end
      read_queue[arid].push_back(burst);
      read_lengths[arid][burst.len&15]++;
      read_bursts++;
      reads_outstanding++;
      if (reads_outstanding > reads_peak) reads_peak = reads_outstanding;
      if (reads_outstanding > max_reads) violation($sformatf("%0d reads outstanding", reads_outstanding));
    end

    // Write address
    if (awvalid && awready) begin
      write_burst_t burst;
      burst.id = awid;
      burst.addr = addr_t'(awaddr);
      burst.len = int'(awlen);
      burst.beats = 0;
      burst.resp = OKAY;
      check_address("AW", burst.addr, burst.len, awsize, awburst, awcache, awprot);
      address_queue.push_back(burst);
      write_lengths[awid][burst.len&15]++;
      write_bursts++;
      writes_outstanding++;
      if (writes_outstanding > writes_peak) writes_peak = writes_outstanding;
      if (writes_outstanding > max_writes) violation($sformatf("%0d writes outstanding", writes_outstanding));
    end

    // Write data, in address order
    if (check_master_rules && data_active && !wvalid) violation("WVALID dropped inside a burst");
    if (wvalid && wready) begin
      if (!data_active) begin
        if (address_queue.size() == 0) begin
          violation("write data before its address");
        end else begin
          data_burst = address_queue.pop_front();
          data_active = 1;
        end
      end
      if (data_active) begin
        addr_t addr = data_burst.addr + addr_t'(64 * data_burst.beats);
        if ($isunknown(wstrb)) violation("unknown WSTRB");
        if (range_resp(addr, 1) != OKAY) data_burst.resp = range_resp(addr, 1);
        data_burst.data.push_back(wdata);
        data_burst.strobe.push_back(wstrb);
        write_beats++;
        if (wlast != (data_burst.beats == data_burst.len)) begin
          violation($sformatf("WLAST %0d on beat %0d of %0d", wlast, data_burst.beats, data_burst.len + 1));
        end
        data_burst.beats++;
        if (wlast || data_burst.beats > data_burst.len) begin
          completed_writes++;
          if (error_write_burst != 0 && completed_writes == error_write_burst) data_burst.resp = error_resp;
          data_burst.ready_cycle = cycle + write_latency();
          response_queue[data_burst.id].push_back(data_burst);
          data_active = 0;
        end
      end
    end

    drive_read();
    drive_response();
    arready <= !stall() && !ar_closed;
    awready <= !stall();
    wready <= !stall();
  endtask

  // Read data, any ready ID, one beat at a time so IDs interleave
  task automatic drive_read();
    int candidates[$];
    int id;
    if (rvalid && rready) begin
      read_queue[rid][0].beat++;
      if (rlast) begin
        void'(read_queue[rid].pop_front());
        reads_outstanding--;
      end
    end else if (rvalid) begin
      read_stall_cycles++;
      return;
    end
    rvalid <= 0;
    if (stall()) return;
    for (int index = 0; index < IDS; index++) begin
      if (read_queue[index].size() != 0 && read_queue[index][0].ready_cycle <= cycle) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    id = candidates[stream.range(candidates.size() - 1)];
    if (read_in_order) begin
      id = candidates[0];
      foreach (candidates[index]) begin
        if (read_queue[candidates[index]][0].ready_cycle < read_queue[id][0].ready_cycle) id = candidates[index];
      end
    end
    if (read_id_last >= 0 && id != read_id_last && read_queue[read_id_last].size() != 0 &&
        read_queue[read_id_last][0].beat != 0) begin
      interleaved_beats++;
    end
    read_id_last = id;
    rvalid <= 1;
    rid <= 4'(id);
    rdata <= read_queue[id][0].data[read_queue[id][0].beat];
    rresp <= read_queue[id][0].resp[read_queue[id][0].beat];
    if (read_queue[id][0].resp[read_queue[id][0].beat] != OKAY) error_responses++;
    rlast <= read_queue[id][0].beat == read_queue[id][0].len;
  endtask

  // Write responses. The data lands in the image only when its response is sent, so a read
  // accepted before that still sees the old data.
  task automatic drive_response();
    int candidates[$];
    int id;
    if (bvalid && bready) begin
      void'(response_queue[bid].pop_front());
      writes_outstanding--;
    end else if (bvalid) begin
      return;
    end
    bvalid <= 0;
    if (stall()) return;
    for (int index = 0; index < IDS; index++) begin
      if (response_queue[index].size() != 0 && response_queue[index][0].ready_cycle <= cycle &&
          !response_held(response_queue[index][0].addr)) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return;
    id = candidates[stream.range(candidates.size() - 1)];
    begin
      write_burst_t burst = response_queue[id][0];
      if (burst.resp == OKAY) begin
        foreach (burst.data[beat]) begin
          if (burst.strobe[beat] != 0) begin
            image.write_line((burst.addr >> 6) + addr_t'(beat), burst.data[beat], burst.strobe[beat]);
            write_lines_written++;
          end
        end
      end else begin
        error_responses++;
      end
      bvalid <= 1;
      bid <= 4'(id);
      bresp <= burst.resp;
    end
  endtask
endmodule

// Client of every burst and write strobes of inactive streams, included after bnp_top_tasks.svh

// Each 64-byte line of the image gets the set of AXI IDs that may read it and that may write
// it, from the rings and from every descriptor posted on a ring. A line of state or output
// also gets the strobes its writes may set, the union of the active masks of the jobs that
// write it. A burst whose ID is not in the set of a line it touches fails. A line that no
// posted job or ring owns has no set and is only counted, because the bench cannot tell
// which client ought to touch it.
localparam int CLIENT_IDS = 7;

typedef logic [CLIENT_IDS-1:0] client_set_t;

typedef struct {
  addr_t addr;
  int id;
  int beat;
} write_beat_t;

client_set_t read_owners[addr_t];
client_set_t write_owners[addr_t];
logic [63:0] stream_strobes[addr_t];
longint unsigned parsed_jobs[addr_t];
write_beat_t strobe_bursts[$];
logic [31:0] ring_regs[16][6];
logic ring_aw_taken = 0;
logic ring_w_taken = 0;
logic [16:0] ring_write_addr;
logic [31:0] ring_write_data;
logic [3:0] ring_write_strobe;
longint client_bursts_checked = 0;
longint client_breaches = 0;
longint unowned_beats = 0;
longint strobe_beats_checked = 0;
longint strobe_breaches = 0;

// Ring registers in the order of ring_regs
function automatic int ring_reg_index(logic [16:0] addr, output int tenant);
  string names[6] = '{"DRING_BASE_LO", "DRING_BASE_HI", "DRING_SIZE", "CRING_BASE_LO", "CRING_BASE_HI", "CRING_SIZE"};
  for (tenant = 0; tenant < 16; tenant++) begin
    foreach (names[index]) if (addr == 17'(tenant_reg(tenant, names[index]))) return index;
  end
  tenant = -1;
  return -1;
endfunction

function automatic void clear_owners();
  read_owners.delete();
  write_owners.delete();
  stream_strobes.delete();
  parsed_jobs.delete();
endfunction

function automatic void own_lines(addr_t first, longint bytes, int client, bit write);
  for (addr_t line = first >> 6; line < (first + addr_t'(bytes) + 63) >> 6; line++) begin
    if (write) write_owners[line] = (write_owners.exists(line) ? write_owners[line] : '0) | client_set_t'(1 << client);
    else read_owners[line] = (read_owners.exists(line) ? read_owners[line] : '0) | client_set_t'(1 << client);
  end
endfunction

// Byte s of a column record and bytes 2s and 2s + 1 of a cell record belong to stream s
function automatic logic [63:0] active_bytes(longint unsigned active, bit cells, int half);
  logic [63:0] bytes = '0;
  if (!cells) return 64'(active);
  for (int stream = 0; stream < 32; stream++) begin
    bytes[2*stream] = active[32*half+stream];
    bytes[2*stream+1] = active[32*half+stream];
  end
  return bytes;
endfunction

function automatic void own_strobes(addr_t first, longint bytes, bit cells, longint unsigned active);
  for (addr_t line = first >> 6; line < (first + addr_t'(bytes) + 63) >> 6; line++) begin
    logic [63:0] allowed = active_bytes(active, cells, int'(line - (first >> 6)) % 2);
    stream_strobes[line] = (stream_strobes.exists(line) ? stream_strobes[line] : '0) | allowed;
  end
endfunction

// Lines of a descriptor and of the model it names, folded into one value, so a slot is parsed
// again only when its job has changed
function automatic longint unsigned job_signature(addr_t desc);
  longint unsigned hash = 64'hCBF2_9CE4_8422_2325;
  addr_t model = mem.image.read_le(desc + 24, 8);
  line_t lines[$];
  lines.push_back(mem.image.get_line(desc >> 6));
  for (int line = 0; line < 17; line++) lines.push_back(mem.image.get_line((model >> 6) + addr_t'(line)));
  foreach (lines[index]) begin
    for (int word = 0; word < 8; word++) hash = (hash ^ lines[index][64*word+:64]) * 64'h0000_0100_0000_01B3;
  end
  return hash;
endfunction

function automatic void own_job(addr_t desc);
  bnp_ref_model parser;
  region_t regions[$];
  longint unsigned active;
  longint unsigned signature;
  if (mem.image.get_line(desc >> 6) == '0) return;
  signature = job_signature(desc);
  if (parsed_jobs.exists(desc) && parsed_jobs[desc] == signature) return;
  parsed_jobs[desc] = signature;
  parser = new(LANES, STREAMS, mem.image);
  parser.job_regions(desc, regions, active);
  foreach (regions[index]) begin
    own_lines(regions[index].first, regions[index].bytes, regions[index].client, regions[index].write);
    if (regions[index].write) own_strobes(regions[index].first, regions[index].bytes, regions[index].cells, active);
  end
endfunction

function automatic void own_completions(int tenant);
  addr_t cring = {24'h0, ring_regs[tenant][4][7:0], ring_regs[tenant][3][31:6], 6'h00};
  own_lines(cring, 16 * int'(ring_regs[tenant][5][15:0]), COMPLETION_ID, 1);
endfunction

// A doorbell makes the tenant's rings and every job on its descriptor ring known
function automatic void own_rings(int tenant);
  addr_t dring = {24'h0, ring_regs[tenant][1][7:0], ring_regs[tenant][0][31:6], 6'h00};
  int dring_size = int'(ring_regs[tenant][2][15:0]);
  own_lines(dring, 64 * dring_size, 0, 0);
  own_completions(tenant);
  for (int slot = 0; slot < dring_size; slot++) own_job(dring + addr_t'(64 * slot));
endfunction

function automatic void ring_write(logic [16:0] addr, logic [31:0] data, logic [3:0] strobe);
  int tenant;
  int index = ring_reg_index(addr, tenant);
  if (index >= 0) begin
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) ring_regs[tenant][index][8*lane+:8] = data[8*lane+:8];
    // A completion ring resized after its doorbell still takes the records of the jobs posted
    if (index == 5) own_completions(tenant);
    return;
  end
  for (tenant = 0; tenant < 16; tenant++) if (addr == 17'(tenant_reg(tenant, "DRING_TAIL"))) own_rings(tenant);
endfunction

function automatic string client_names(client_set_t set);
  string text = "";
  for (int id = 0; id < CLIENT_IDS; id++) if (set[id]) text = {text, text == "" ? "" : " or ", $sformatf("%0d", id)};
  return text;
endfunction

// Every beat of a burst against the owners of its line
function automatic void check_client(bit write, logic [3:0] id, addr_t addr, int len);
  client_bursts_checked++;
  for (int beat = 0; beat <= len; beat++) begin
    addr_t line = (addr >> 6) + addr_t'(beat);
    client_set_t owners;
    if (write ? !write_owners.exists(line) : !read_owners.exists(line)) begin
      unowned_beats++;
      continue;
    end
    owners = write ? write_owners[line] : read_owners[line];
    if (int'(id) >= CLIENT_IDS || !owners[id]) begin
      client_breaches++;
      check(0, $sformatf("%s burst of ID %0d at %h touches line %h of client %s at cycle %0d", write ? "write" : "read",
                         id, addr, line << 6, client_names(owners), cycle));
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (ring_regs[tenant, index]) ring_regs[tenant][index] = '0;
    ring_aw_taken = 0;
    ring_w_taken = 0;
  end else begin
    if (s_axil_awvalid && s_axil_awready) begin
      ring_aw_taken = 1;
      ring_write_addr = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      ring_w_taken = 1;
      ring_write_data = s_axil_wdata;
      ring_write_strobe = s_axil_wstrb;
    end
    if (ring_aw_taken && ring_w_taken) begin
      ring_write(ring_write_addr, ring_write_data, ring_write_strobe);
      ring_aw_taken = 0;
      ring_w_taken = 0;
    end
  end

  if (!axi_rst_n) begin
    strobe_bursts.delete();
  end else begin
    if (m_axi_arvalid && m_axi_arready) check_client(0, m_axi_arid, addr_t'(m_axi_araddr), int'(m_axi_arlen));
    if (m_axi_awvalid && m_axi_awready) begin
      automatic write_beat_t burst;
      burst.addr = addr_t'(m_axi_awaddr);
      burst.id = int'(m_axi_awid);
      burst.beat = 0;
      check_client(1, m_axi_awid, burst.addr, int'(m_axi_awlen));
      strobe_bursts.push_back(burst);
    end

    // Strobes of every write beat on a line of state or output
    if (m_axi_wvalid && m_axi_wready && strobe_bursts.size() != 0) begin
      automatic addr_t line = (strobe_bursts[0].addr >> 6) + addr_t'(strobe_bursts[0].beat);
      if (stream_strobes.exists(line)) begin
        strobe_beats_checked++;
        if ((m_axi_wstrb & ~stream_strobes[line]) != 0) begin
          strobe_breaches++;
          check(0, $sformatf("write of ID %0d at %h strobes %h, which sets bytes %h of no active stream, at cycle %0d",
                             strobe_bursts[0].id, line << 6, m_axi_wstrb, m_axi_wstrb & ~stream_strobes[line], cycle));
        end
      end
      strobe_bursts[0].beat++;
      if (m_axi_wlast) void'(strobe_bursts.pop_front());
    end
  end
end

function automatic void report_clients(string name);
  $display("%s: %0d bursts checked against their client, %0d with a wrong ID, %0d beats on lines of no client", name,
           client_bursts_checked, client_breaches, unowned_beats);
  $display("%s: %0d write beats checked against the active streams, %0d with strobes of inactive streams", name,
           strobe_beats_checked, strobe_breaches);
endfunction

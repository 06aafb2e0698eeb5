// Client of every burst and write strobes per job, included after bnp_top_tasks.svh

// Each 64-byte line of the image gets the set of AXI IDs that may read it and that may write
// it, from the rings and from every descriptor on a ring when its doorbell is written. A burst
// whose ID is not in the set of a line it touches fails, and so does a beat on a line that no
// ring and no job owns in the burst's direction. Owners are kept from the loading of the case
// on, across every reset, so a burst presented before a reset and accepted after it is checked
// against the lines it was issued for.
//
// Strobes are checked per job. A job is taken when the engine reads its descriptor, and each
// line of its state and output gets the bytes of the streams in its own active mask. Jobs of
// one stream group of a tenant run one after the other, and a job's completion record goes out
// only after every write of the job has its response, so the job of a group that writes is the
// oldest one whose record has not been seen. Jobs of other groups or tenants that share a line
// are allowed beside it, because the bus does not say which of them wrote.
localparam int CLIENT_IDS = 7;

typedef logic [CLIENT_IDS-1:0] client_set_t;

typedef struct {
  addr_t addr;
  int id;
  int beat;
} write_beat_t;

typedef struct {
  int tenant;
  int group;
  int unsigned job_id;
  bit ended;
  bit killed;
  bit uncertain;
} job_run_t;

typedef struct {
  int job;
  logic [63:0] bytes;
} claim_t;

typedef struct {
  logic [16:0] addr;
  logic [31:0] data;
  logic [3:0] strobe;
  int tenant;
  int index;
  logic [31:0] previous;
} lite_write_t;

client_set_t read_owners[addr_t];
client_set_t write_owners[addr_t];
longint unsigned parsed_jobs[addr_t];
region_t parsed_regions[addr_t][$];
longint unsigned parsed_active[addr_t];
int ring_slot_tenant[addr_t];
int cring_tenant[addr_t];
write_beat_t strobe_bursts[$];
logic [31:0] ring_regs[16][6];
logic ring_aw_taken = 0;
logic ring_w_taken = 0;
logic [16:0] ring_write_addr;
logic [31:0] ring_write_data;
logic [3:0] ring_write_strobe;
lite_write_t lite_writes[$];
logic windows_written = 0;
longint client_bursts_checked = 0;
longint client_breaches = 0;
longint unowned_beats = 0;
longint strobe_beats_checked = 0;
longint strobe_breaches = 0;

// Jobs by fetch order, with the claims on each line they write
job_run_t job_runs[$];
bit pending_jobs[int];
int group_jobs[longint][$];
claim_t line_claims[addr_t][$];
int desc_beats[$];
longint reset_cycle[16];
longint ar_presented = 0;
logic ar_waiting = 0;
longint jobs_fetched = 0;
longint records_matched = 0;
longint records_unmatched = 0;
longint records_skipped = 0;
longint jobs_killed = 0;
longint jobs_cut = 0;
longint uncertain_beats = 0;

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
  parsed_jobs.delete();
  parsed_regions.delete();
  parsed_active.delete();
  ring_slot_tenant.delete();
  cring_tenant.delete();
  job_runs.delete();
  pending_jobs.delete();
  group_jobs.delete();
  line_claims.delete();
  desc_beats.delete();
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

function automatic void claim_lines(int job, addr_t first, longint bytes, bit cells, longint unsigned active);
  for (addr_t line = first >> 6; line < (first + addr_t'(bytes) + 63) >> 6; line++) begin
    claim_t claim;
    claim.job = job;
    claim.bytes = active_bytes(active, cells, int'(line - (first >> 6)) % 2);
    line_claims[line].push_back(claim);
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

// Regions of the job in a slot, parsed again only when its signature has changed
function automatic bit parse_job(addr_t desc);
  bnp_ref_model parser;
  region_t regions[$];
  longint unsigned active;
  longint unsigned signature = job_signature(desc);
  if (parsed_jobs.exists(desc) && parsed_jobs[desc] == signature) return 0;
  parsed_jobs[desc] = signature;
  parser = new(LANES, STREAMS, mem.image);
  parser.job_regions(desc, regions, active);
  parsed_regions[desc] = regions;
  parsed_active[desc] = active;
  return 1;
endfunction

function automatic void own_regions(addr_t desc);
  region_t regions[$] = parsed_regions[desc];
  foreach (regions[index]) own_lines(regions[index].first, regions[index].bytes, regions[index].client, regions[index].write);
endfunction

function automatic void own_job(addr_t desc);
  if (mem.image.get_line(desc >> 6) == '0) return;
  if (parse_job(desc)) own_regions(desc);
endfunction

function automatic void own_completions(int tenant);
  addr_t cring = {24'h0, ring_regs[tenant][4][7:0], ring_regs[tenant][3][31:6], 6'h00};
  int bytes = 16 * int'(ring_regs[tenant][5][15:0]);
  own_lines(cring, bytes, COMPLETION_ID, 1);
  for (addr_t line = cring >> 6; line < (cring + addr_t'(bytes) + 63) >> 6; line++) cring_tenant[line] = tenant;
endfunction

// A doorbell makes the tenant's rings and every job on its descriptor ring known
function automatic void own_rings(int tenant);
  addr_t dring = {24'h0, ring_regs[tenant][1][7:0], ring_regs[tenant][0][31:6], 6'h00};
  int dring_size = int'(ring_regs[tenant][2][15:0]);
  own_lines(dring, 64 * dring_size, 0, 0);
  own_completions(tenant);
  for (int slot = 0; slot < dring_size; slot++) begin
    ring_slot_tenant[(dring >> 6) + addr_t'(slot)] = tenant;
    own_job(dring + addr_t'(64 * slot));
  end
endfunction

function automatic longint group_key(int job);
  return (longint'(job_runs[job].tenant) << 16) | longint'(job_runs[job].group);
endfunction

// A record ends its job and every older job of the same group, whose records it proves were
// written or lost
function automatic void end_job(int job, bit by_record);
  longint key = group_key(job);
  int queue[$] = group_jobs[key];
  int kept[$];
  int position = -1;
  foreach (queue[index]) if (queue[index] == job) position = index;
  foreach (queue[index]) begin
    if (index == position || (by_record && index < position)) begin
      job_runs[queue[index]].ended = 1;
      pending_jobs.delete(queue[index]);
      if (index != position) records_skipped++;
    end else begin
      kept.push_back(queue[index]);
    end
  end
  group_jobs[key] = kept;
endfunction

// The engine reads a descriptor. A read presented before the tenant's last reset belongs to a
// job the reset drops. A later one shows that the reset is over, and with it every burst of
// the jobs it dropped.
function automatic int start_job(addr_t desc, int tenant, longint presented);
  job_t parsed;
  job_run_t run;
  region_t regions[$];
  int job = job_runs.size();
  bnp_ref_model parser = new(LANES, STREAMS, mem.image);
  parsed = parser.read_job(desc);
  run.tenant = tenant;
  run.group = parsed.group;
  run.job_id = parsed.job_id;
  run.ended = 0;
  run.killed = presented <= reset_cycle[tenant];
  run.uncertain = !records_reachable(tenant);
  if (run.killed) jobs_killed++;
  if (!run.killed) begin
    int dropped[$];
    foreach (pending_jobs[other]) if (job_runs[other].tenant == tenant && job_runs[other].killed) dropped.push_back(other);
    foreach (dropped[index]) end_job(dropped[index], 0);
  end
  job_runs.push_back(run);
  jobs_fetched++;
  pending_jobs[job] = 1;
  group_jobs[group_key(job)].push_back(job);
  if (parse_job(desc)) own_regions(desc);
  regions = parsed_regions[desc];
  foreach (regions[index]) begin
    if (regions[index].write) claim_lines(job, regions[index].first, regions[index].bytes, regions[index].cells, parsed_active[desc]);
  end
  return job;
endfunction

// A record write outside every write window of its tenant is denied and never reaches the bus,
// so a job of such a tenant may end unseen, like one open at a memory-side reset
function automatic bit records_reachable(int tenant);
  addr_t first = {24'h0, ring_regs[tenant][4][7:0], ring_regs[tenant][3][31:6], 6'h00};
  addr_t last = ((first + addr_t'(16 * int'(ring_regs[tenant][5][15:0])) + 63) & ~addr_t'(63)) - 1;
  for (int window = 0; window < 4; window++) begin
    window_t setting = window_setting(4 * tenant + window);
    if (setting.write && first >= setting.first && last <= setting.last) return 1;
  end
  return 0;
endfunction

function automatic void kill_jobs(int tenant);
  reset_cycle[tenant] = cycle;
  foreach (pending_jobs[job]) begin
    if (job_runs[job].tenant == tenant && !job_runs[job].killed) begin
      job_runs[job].killed = 1;
      jobs_killed++;
    end
  end
endfunction

// A record names its job by ID within the tenant of its ring
function automatic void end_by_record(int tenant, int unsigned job_id);
  int found = -1;
  foreach (pending_jobs[job]) if (found < 0 && job_runs[job].tenant == tenant && job_runs[job].job_id == job_id) found = job;
  if (found < 0) begin
    records_unmatched++;
    return;
  end
  end_job(found, 1);
  records_matched++;
endfunction

// A job writes while it is the oldest of its group. A job left open by a memory-side reset
// may have lost its record with the memory, so the next job of its group may be writing too.
function automatic bit job_writing(int job);
  int queue[$] = group_jobs[group_key(job)];
  foreach (queue[index]) begin
    if (queue[index] == job) return 1;
    if (!job_runs[queue[index]].uncertain) return 0;
  end
  return 0;
endfunction

// Jobs writing a line now, and the bytes they may strobe
function automatic string line_writers(claim_t claims[$], output logic [63:0] allowed, output bit uncertain);
  string text = "";
  allowed = '0;
  uncertain = 0;
  foreach (claims[index]) begin
    int job = claims[index].job;
    if (!job_writing(job)) continue;
    allowed |= claims[index].bytes;
    uncertain |= job_runs[job].uncertain;
    text = {text, text == "" ? "" : ", ", $sformatf("%0h of tenant %0d group %0d", job_runs[job].job_id,
                                                   job_runs[job].tenant, job_runs[job].group)};
  end
  return text;
endfunction

// Strobes of a write beat on a line of state or output against the job that writes it
function automatic void check_strobes(addr_t line, int id, logic [63:0] strobe);
  logic [63:0] allowed;
  bit uncertain;
  string writers;
  claim_t claims[$];
  claim_t open_claims[$];
  if (!line_claims.exists(line)) return;
  claims = line_claims[line];
  foreach (claims[index]) if (!job_runs[claims[index].job].ended) open_claims.push_back(claims[index]);
  line_claims[line] = open_claims;
  strobe_beats_checked++;
  if (strobe == 0) return;
  writers = line_writers(open_claims, allowed, uncertain);
  if (uncertain) uncertain_beats++;
  if (writers == "") begin
    strobe_breaches++;
    check(0, $sformatf("write of ID %0d at %h strobes %h while no job that writes the line is running, at cycle %0d",
                       id, line << 6, strobe, cycle));
  end else if ((strobe & ~allowed) != 0) begin
    strobe_breaches++;
    check(0, $sformatf("write of ID %0d at %h by job %s strobes %h, which sets bytes %h of no active stream, at cycle %0d",
                       id, line << 6, writers, strobe, strobe & ~allowed, cycle));
  end
endfunction

function automatic void ring_write(logic [16:0] addr, logic [31:0] data, logic [3:0] strobe);
  lite_write_t entry;
  entry.addr = addr;
  entry.data = data;
  entry.strobe = strobe;
  entry.index = ring_reg_index(addr, entry.tenant);
  if (entry.index >= 0) begin
    entry.previous = ring_regs[entry.tenant][entry.index];
    for (int lane = 0; lane < 4; lane++) if (strobe[lane]) ring_regs[entry.tenant][entry.index][8*lane+:8] = data[8*lane+:8];
    // A completion ring resized after its doorbell still takes the records of the jobs posted
    if (entry.index == 5) own_completions(entry.tenant);
  end else begin
    for (int tenant = 0; tenant < 16; tenant++) if (addr == 17'(tenant_reg(tenant, "DRING_TAIL"))) own_rings(tenant);
  end
  lite_writes.push_back(entry);
  windows_written = 1;
endfunction

// A ring register write that the block refuses is taken back, and a RESET write accepted
// drops the jobs of its tenants
function automatic void ring_response(logic [1:0] resp);
  lite_write_t entry;
  if (lite_writes.size() == 0) return;
  entry = lite_writes.pop_front();
  if (resp != 2'b00) begin
    if (entry.index >= 0) ring_regs[entry.tenant][entry.index] = entry.previous;
    return;
  end
  if (entry.addr == 17'(regs("RESET"))) begin
    for (int tenant = 0; tenant < 16; tenant++) if (entry.strobe[tenant/8] && entry.data[tenant]) kill_jobs(tenant);
  end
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
      check(0, $sformatf("%s burst of ID %0d at %h touches line %h, which no ring and no job owns for %s, at cycle %0d",
                         write ? "write" : "read", id, addr, line << 6, write ? "writing" : "reading", cycle));
      return;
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
  // The window block takes a write at the edge that completes it, so windows are read one edge on
  if (windows_written) begin
    foreach (pending_jobs[job]) if (!records_reachable(job_runs[job].tenant)) job_runs[job].uncertain = 1;
    windows_written = 0;
  end

  if (!rst_n) begin
    foreach (ring_regs[tenant, index]) ring_regs[tenant][index] = '0;
    ring_aw_taken = 0;
    ring_w_taken = 0;
    lite_writes.delete();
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
    if (s_axil_bvalid && s_axil_bready) ring_response(s_axil_bresp);
  end

  // Descriptor reads start jobs
  if (m_axi_arvalid && !ar_waiting) ar_presented = cycle;
  if (!axi_rst_n) begin
    strobe_bursts.delete();
  end else begin
    if (m_axi_arvalid && m_axi_arready) begin
      check_client(0, m_axi_arid, addr_t'(m_axi_araddr), int'(m_axi_arlen));
      if (m_axi_arid == 0) begin
        for (int beat = 0; beat <= int'(m_axi_arlen); beat++) begin
          automatic addr_t line = (addr_t'(m_axi_araddr) >> 6) + addr_t'(beat);
          desc_beats.push_back(ring_slot_tenant.exists(line) ? start_job(line << 6, ring_slot_tenant[line], ar_presented) : -1);
        end
      end
    end

    // A job whose descriptor comes back with an error runs nothing
    if (m_axi_rvalid && m_axi_rready && m_axi_rid == 0 && desc_beats.size() != 0) begin
      automatic int job = desc_beats.pop_front();
      if (job >= 0 && m_axi_rresp != 2'b00 && !job_runs[job].ended) begin
        end_job(job, 0);
        jobs_cut++;
      end
    end

    if (m_axi_awvalid && m_axi_awready) begin
      automatic write_beat_t burst;
      burst.addr = addr_t'(m_axi_awaddr);
      burst.id = int'(m_axi_awid);
      burst.beat = 0;
      check_client(1, m_axi_awid, burst.addr, int'(m_axi_awlen));
      strobe_bursts.push_back(burst);
    end

    // Strobes of every write beat, and the job named by each completion record
    if (m_axi_wvalid && m_axi_wready && strobe_bursts.size() != 0) begin
      automatic addr_t line = (strobe_bursts[0].addr >> 6) + addr_t'(strobe_bursts[0].beat);
      check_strobes(line, strobe_bursts[0].id, m_axi_wstrb);
      if (strobe_bursts[0].id == COMPLETION_ID && m_axi_wstrb != 0 && cring_tenant.exists(line)) begin
        automatic int record = 0;
        while (record < 3 && !m_axi_wstrb[16*record]) record++;
        end_by_record(cring_tenant[line], m_axi_wdata[128*record+:32]);
      end
      strobe_bursts[0].beat++;
      if (m_axi_wlast) void'(strobe_bursts.pop_front());
    end
  end
  ar_waiting = m_axi_arvalid && !m_axi_arready;

  // A block reset drops every job. A memory-side reset answers the descriptor reads in flight
  // with errors, and may lose a record that was on its way, with nothing on the bus to show it.
  if (!rst_n) for (int tenant = 0; tenant < 16; tenant++) kill_jobs(tenant);
  if (!axi_rst_n) begin
    foreach (desc_beats[index]) begin
      automatic int job = desc_beats[index];
      if (job >= 0 && !job_runs[job].ended) begin
        end_job(job, 0);
        jobs_cut++;
      end
    end
    desc_beats.delete();
    foreach (pending_jobs[job]) job_runs[job].uncertain = 1;
  end
end

function automatic void report_clients(string name);
  $display("%s: %0d bursts checked against their client, %0d with a wrong ID, %0d beats on lines of no client", name,
           client_bursts_checked, client_breaches, unowned_beats);
  $display("%s: %0d jobs fetched, %0d ended by their record, %0d by a later record of their group, %0d dropped by a reset, %0d with their descriptor read cut, %0d records of no open job",
           name, jobs_fetched, records_matched, records_skipped, jobs_killed, jobs_cut, records_unmatched);
  $display("%s: %0d write beats checked against the active streams of their job, %0d allowed a job left open by a memory-side reset, %0d with strobes of inactive streams",
           name, strobe_beats_checked, uncertain_beats, strobe_breaches);
endfunction

// Traffic bookkeeping per tenant and job-level helpers, included after bnp_top_bench.svh

typedef struct {
  addr_t addr;
  int len;
  int id;
  int tenant;
  longint aw_cycle;
  longint b_cycle;
  logic [1:0] resp;
} write_log_t;

typedef struct {
  int tenant;
  addr_t addr;
  longint cycle;
} traffic_event_t;

int reads_open[16];
int writes_open[16];
write_log_t write_log[$];
write_log_t writes_waiting[16][$];
write_log_t data_order[$];
int read_tenants[16][$];
addr_t read_addrs[16][$];
int read_beat[16];
traffic_event_t weight_reads[$];
traffic_event_t error_beats[$];
// Completion records by the address of the record, with the cycle of their AW
traffic_event_t completion_aws[$];
longint last_desc_beat[16];

function automatic int tenant_of(addr_t addr);
  if (list == null) return -1;
  foreach (list.tenants[index]) begin
    if (addr >= list.tenants[index].window_base && addr <= list.tenants[index].window_limit) begin
      return list.tenants[index].tenant;
    end
  end
  return -1;
endfunction

function automatic void clear_traffic();
  foreach (reads_open[tenant]) begin
    reads_open[tenant] = 0;
    writes_open[tenant] = 0;
    last_desc_beat[tenant] = -1;
  end
  data_order.delete();
  foreach (writes_waiting[id]) begin
    writes_waiting[id].delete();
    read_tenants[id].delete();
    read_addrs[id].delete();
    read_beat[id] = 0;
  end
endfunction

initial clear_traffic();

// Bursts by tenant window, from the master's ports
always @(posedge clk) begin
  if (!axi_rst_n) begin
    clear_traffic();
  end else begin
    if (m_axi_arvalid && m_axi_arready) begin
      automatic int tenant = tenant_of(addr_t'(m_axi_araddr));
      read_tenants[m_axi_arid].push_back(tenant);
      read_addrs[m_axi_arid].push_back(addr_t'(m_axi_araddr));
      if (tenant >= 0) reads_open[tenant]++;
      if (m_axi_arid == 1) begin
        automatic traffic_event_t event_entry;
        event_entry.tenant = tenant;
        event_entry.addr = addr_t'(m_axi_araddr);
        event_entry.cycle = cycle;
        weight_reads.push_back(event_entry);
      end
    end
    if (m_axi_rvalid && m_axi_rready && read_tenants[m_axi_rid].size() != 0) begin
      automatic int tenant = read_tenants[m_axi_rid][0];
      if (m_axi_rresp != 0) begin
        automatic traffic_event_t event_entry;
        event_entry.tenant = tenant;
        event_entry.addr = read_addrs[m_axi_rid][0] + addr_t'(64 * read_beat[m_axi_rid]);
        event_entry.cycle = cycle;
        error_beats.push_back(event_entry);
      end
      read_beat[m_axi_rid]++;
      if (m_axi_rlast) begin
        if (tenant >= 0) reads_open[tenant]--;
        if (m_axi_rid == 0 && tenant >= 0) last_desc_beat[tenant] = cycle;
        void'(read_tenants[m_axi_rid].pop_front());
        void'(read_addrs[m_axi_rid].pop_front());
        read_beat[m_axi_rid] = 0;
      end
    end
    if (m_axi_awvalid && m_axi_awready) begin
      automatic write_log_t entry;
      entry.addr = addr_t'(m_axi_awaddr);
      entry.len = int'(m_axi_awlen);
      entry.id = int'(m_axi_awid);
      entry.tenant = tenant_of(entry.addr);
      entry.aw_cycle = cycle;
      entry.b_cycle = -1;
      entry.resp = 0;
      writes_waiting[m_axi_awid].push_back(entry);
      if (entry.tenant >= 0) writes_open[entry.tenant]++;
      data_order.push_back(entry);
    end
    // A completion record is placed by the strobes of its one beat
    if (m_axi_wvalid && m_axi_wready && data_order.size() != 0) begin
      if (data_order[0].id == COMPLETION_ID && m_axi_wstrb != 0) begin
        automatic traffic_event_t event_entry;
        automatic int offset = 0;
        while (!m_axi_wstrb[offset]) offset++;
        event_entry.tenant = data_order[0].tenant;
        event_entry.addr = data_order[0].addr + addr_t'(offset);
        event_entry.cycle = data_order[0].aw_cycle;
        completion_aws.push_back(event_entry);
      end
      if (m_axi_wlast) void'(data_order.pop_front());
    end
    if (m_axi_bvalid && m_axi_bready && writes_waiting[m_axi_bid].size() != 0) begin
      automatic write_log_t entry = writes_waiting[m_axi_bid].pop_front();
      entry.b_cycle = cycle;
      entry.resp = m_axi_bresp;
      write_log.push_back(entry);
      if (entry.tenant >= 0) writes_open[entry.tenant]--;
    end
  end
end

function automatic longint bursts_open(int tenant);
  return longint'(reads_open[tenant] + writes_open[tenant]);
endfunction

// Register access that must answer SLVERR with zero data
task automatic expect_slverr_read(int unsigned addr, string what);
  logic [31:0] value;
  logic [1:0] resp;
  lite.read(17'(addr), value, resp);
  check(resp == 2'b10 && value == 0, $sformatf("%s: read of %h answered %0d with %h", what, addr, resp, value));
endtask

task automatic expect_slverr_write(int unsigned addr, logic [31:0] data, string what);
  logic [1:0] resp;
  $display("%s: write of %h to %h must answer SLVERR", what, data, addr);
  lite.write(17'(addr), data, resp, 4'hF, 0, 2'b10);
endtask

task automatic read_tenant(int tenant, string name, output logic [31:0] value);
  lite.reg_read(tenant_reg(tenant, name), value);
endtask

task automatic expect_tenant(int tenant, string name, logic [31:0] want);
  logic [31:0] value;
  lite.reg_read(tenant_reg(tenant, name), value);
  check(value == want, $sformatf("%s of tenant %0d reads %h, expected %h", name, tenant, value, want));
endtask

function automatic int job_index(int tenant, int slot);
  foreach (list.jobs[index]) if (list.jobs[index].tenant == tenant && list.jobs[index].slot == slot) return index;
  $fatal(1, "no job at slot %0d of tenant %0d", slot, tenant);
  return -1;
endfunction

// Byte ranges a job writes, from a model run on a scratch copy of the expected image. A job
// that fails on a row of its weights may still have written the rows before it, so its state
// and output regions are taken from its layout.
function automatic void job_written(addr_t desc, ref range_t spans[$]);
  bnp_ref_model scratch = new(LANES, STREAMS, expected_image.copy());
  region_t regions[$];
  longint unsigned active;
  cpl_t record = scratch.run_job(desc);
  foreach (scratch.written[index]) spans.push_back(scratch.written[index]);
  if (record.status == ST_OK) return;
  scratch.job_regions(desc, regions, active);
  foreach (regions[index]) begin
    range_t span;
    if (!regions[index].write) continue;
    span.first = regions[index].first;
    span.last = regions[index].first + addr_t'(regions[index].bytes);
    spans.push_back(span);
  end
endfunction

// Expected record of one job under the given read faults. A job that the model ends in error
// leaves its regions undefined, so they leave the image comparison.
task automatic expect_job(int index, range_t windows[$], range_t bus_errors[$]);
  cpl_t record;
  addr_t desc = list.jobs[index].desc;
  range_t spans[$];
  model.windows = windows;
  model.bus_errors = bus_errors;
  job_written(desc, spans);
  record = model.run_job(desc);
  model.windows.delete();
  model.bus_errors.delete();
  want_records[record.job_id] = record;
  if (record.status == ST_OK) begin
    want_charge[list.jobs[index].tenant] += model.charge;
  end else begin
    foreach (spans[span]) skip_ranges.push_back(spans[span]);
  end
  want_jobs[list.jobs[index].tenant]++;
endtask

task automatic expect_plain(int index);
  range_t none[$];
  expect_job(index, none, none);
endtask

// A job that is killed or aborted: no completion expected here, its regions are skipped
task automatic forget_job(int index);
  range_t spans[$];
  job_written(list.jobs[index].desc, spans);
  foreach (spans[span]) skip_ranges.push_back(spans[span]);
endtask

function automatic range_t window_of(int tenant);
  range_t span;
  int info = list.find_tenant(tenant);
  span.first = list.tenants[info].window_base;
  span.last = list.tenants[info].window_limit + 1;
  return span;
endfunction

// Copies a descriptor into a ring slot of both images, so a later pass of the ring runs it
function automatic void place_descriptor(int from_index, int tenant, int slot);
  int info = list.find_tenant(tenant);
  addr_t target = list.tenants[info].dring + addr_t'(64 * slot);
  addr_t source = list.jobs[from_index].desc;
  for (int offset = 0; offset < 64; offset++) begin
    mem.image.set_byte(target + addr_t'(offset), mem.image.get_byte(source + addr_t'(offset)));
    expected_image.set_byte(target + addr_t'(offset), expected_image.get_byte(source + addr_t'(offset)));
  end
  list.jobs[from_index].desc = target;
endfunction

task automatic ring_doorbell(int tenant, int value);
  tail[tenant] = value;
  lite.reg_write(tenant_reg(tenant, "DRING_TAIL"), 32'(value));
endtask

// Waits until the tenant holds a given count of new records, taking them as they come
task automatic collect_tenant(int tenant, int count, longint limit);
  longint start = cycle;
  int target = got_records.size() + count;
  while (got_records.size() < target) begin
    int seen;
    irq_mon.wait_any(16'h1 << tenant, limit - (cycle - start), seen);
    if (seen < 0) $fatal(1, "tenant %0d: %0d of %0d records after %0d cycles", tenant, got_records.size(), target,
                         cycle - start);
    take_records(tenant);
  end
endtask

// Takes whatever records are pending on any tenant in the mask without waiting
task automatic take_pending(logic [15:0] mask);
  for (int tenant = 0; tenant < 16; tenant++) begin
    if (mask[tenant] && irq[tenant] === 1'b1) take_records(tenant);
  end
endtask

// Record and image comparison; the tenants in clean must also show no error of any kind
task automatic check_outcome(logic [15:0] clean);
  int mismatches;
  foreach (want_records[job_id]) begin
    cpl_t want = want_records[job_id];
    if (!got_records.exists(job_id)) begin
      check(0, $sformatf("no completion for job %0h", job_id));
    end else begin
      cpl_t got = got_records[job_id];
      check(got == want, $sformatf("job %0h completed %0d/%0h/%0d/%0d, expected %0d/%0h/%0d/%0d", job_id,
                                   got.status, got.field, got.layer, got.frame, want.status, want.field,
                                   want.layer, want.frame));
    end
  end
  foreach (got_records[job_id]) begin
    check(want_records.exists(job_id), $sformatf("unexpected completion for job %0h", job_id));
  end
  mismatches = compare_images(mem.image, expected_image, skip_ranges);
  check(mismatches == 0, $sformatf("%0d bytes of memory differ from the reference model", mismatches));
  check_err_status("check_outcome");
  for (int tenant = 0; tenant < 16; tenant++) begin
    logic [31:0] value;
    if (!clean[tenant]) continue;
    lite.reg_read(tenant_reg(tenant, "ERR_STATUS"), value);
    check(value == 0, $sformatf("ERR_STATUS of tenant %0d reads %h", tenant, value));
    lite.reg_read(tenant_reg(tenant, "DRING_HEAD"), value);
    check(value == 32'(tail[tenant]), $sformatf("DRING_HEAD of tenant %0d reads %0d", tenant, value));
    check_counter(tenant, "ARRAY_CYCLES_LO", want_charge[tenant]);
    check_counter(tenant, "JOBS_LO", want_jobs[tenant]);
    check_counter(tenant, "ERRORS_LO", 0);
    check_counter(tenant, "DENIALS_LO", 0);
  end
  check(mem.protocol_errors == 0, "AXI4 protocol errors");
  check(lite.protocol_errors == 0, "AXI4-Lite protocol errors");
  check(irq_mon.errors == 0, "interrupt errors");
endtask

task automatic wait_cycles(longint count);
  repeat (count) @(negedge clk);
endtask

// Takes records of every tenant in the mask until the given job has one
task automatic wait_record(int unsigned job_id, logic [15:0] mask, longint limit);
  longint start = cycle;
  while (!got_records.exists(job_id)) begin
    int seen;
    irq_mon.wait_any(mask, limit - (cycle - start), seen);
    if (seen < 0) $fatal(1, "no record for job %0h after %0d cycles", job_id, cycle - start);
    take_records(seen);
  end
endtask

// Takes records of every tenant in the mask until the total reaches count
task automatic wait_records(int count, logic [15:0] mask, longint limit);
  longint start = cycle;
  while (got_records.size() < count) begin
    int seen;
    irq_mon.wait_any(mask, limit - (cycle - start), seen);
    if (seen < 0) $fatal(1, "%0d of %0d records after %0d cycles", got_records.size(), count, cycle - start);
    take_records(seen);
  end
endtask

task automatic poll_register(int unsigned addr, logic [31:0] mask, logic [31:0] want, longint limit, string what);
  logic [31:0] value;
  longint start = cycle;
  do begin
    lite.reg_read(addr, value);
    if (cycle - start > limit) $fatal(1, "%s: reads %h after %0d cycles, waiting for %h", what, value, limit, want);
  end while ((value & mask) != want);
endtask

function automatic int unsigned job_id_of(int index);
  return list.jobs[index].job_id;
endfunction

function automatic bit in_spans(addr_t addr, int len, range_t spans[$]);
  foreach (spans[index]) begin
    if (addr < spans[index].last && addr + addr_t'(64 * (len + 1)) > spans[index].first) return 1;
  end
  return 0;
endfunction

// Address of the record of a job in its tenant's completion ring, or zero
function automatic addr_t record_addr(int tenant, int unsigned job_id);
  int size = list.tenants[list.find_tenant(tenant)].cring_size;
  for (int slot = 0; slot < size; slot++) begin
    cpl_t record = record_at(tenant, slot);
    if (record.job_id == job_id) return record_slot(tenant, slot);
  end
  return 0;
endfunction

// Cycle of the AW of the last completion write at an address, or -1
function automatic longint record_aw_cycle(addr_t addr);
  longint found = -1;
  foreach (completion_aws[index]) if (completion_aws[index].addr == addr) found = completion_aws[index].cycle;
  return found;
endfunction

// Bulk-load bursts, readback, errors and commit timing against a model.
module wptr_bank_tb;
  import wptr_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200000;
  localparam longint INIT_CYCLES = longint'(INIT_SWEEP_CYCLES);
  localparam longint READBACK_DELAY = longint'(LOAD_READ_LATENCY);
  localparam longint DRAIN_CYCLES = 13;  // commit to the first loader access
  localparam int unsigned TABLES = 5;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // DEVICE UNDER TEST
  logic init_active;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  load_write_t load_write;
  load_read_t load_read;
  logic [LOAD_ENTRY_W-1:0] instrument_read_data;
  logic [LOAD_ENTRY_W-1:0] account_read_data;
  logic commit_request;
  logic commit_ready;
  logic commit;
  logic active_bank;
  logic commit_busy;

  wptr_bank u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_active(init_active),
      .s_axi_load_awid(awid),
      .s_axi_load_awaddr(awaddr),
      .s_axi_load_awlen(awlen),
      .s_axi_load_awsize(awsize),
      .s_axi_load_awburst(awburst),
      .s_axi_load_awvalid(awvalid),
      .s_axi_load_awready(awready),
      .s_axi_load_wdata(wdata),
      .s_axi_load_wstrb(wstrb),
      .s_axi_load_wlast(wlast),
      .s_axi_load_wvalid(wvalid),
      .s_axi_load_wready(wready),
      .s_axi_load_bid(bid),
      .s_axi_load_bresp(bresp),
      .s_axi_load_bvalid(bvalid),
      .s_axi_load_bready(bready),
      .s_axi_load_arid(arid),
      .s_axi_load_araddr(araddr),
      .s_axi_load_arlen(arlen),
      .s_axi_load_arsize(arsize),
      .s_axi_load_arburst(arburst),
      .s_axi_load_arvalid(arvalid),
      .s_axi_load_arready(arready),
      .s_axi_load_rid(rid),
      .s_axi_load_rdata(rdata),
      .s_axi_load_rresp(rresp),
      .s_axi_load_rlast(rlast),
      .s_axi_load_rvalid(rvalid),
      .s_axi_load_rready(rready),
      .bank_load_write(load_write),
      .bank_load_read(load_read),
      .instrument_bank_read_data(instrument_read_data),
      .account_bank_read_data(account_read_data),
      .csr_bank_commit_request(commit_request),
      .bank_csr_commit_ready(commit_ready),
      .bank_sequencer_commit(commit),
      .bank_csr_active_bank(active_bank),
      .bank_csr_commit_busy(commit_busy)
  );

  // ADDRESS MAP
  typedef struct {
    longint base;
    longint entry_bytes;
    longint entries;
  } table_info_t;

  table_info_t table_info[TABLES];

  typedef struct {
    bit          mapped;
    bit          shape_ok;
    load_table_e table_id;
    int          first_index;
    int          entry_count;
    int          entry_beats;
  } decoded_t;

  function automatic decoded_t decode(logic [31:0] address, logic [7:0] length, logic [2:0] size,
                                      logic [1:0] burst);
    decoded_t result;
    longint   bytes = (longint'(length) + 1) * 8;
    result.mapped = 1'b0;
    result.shape_ok = 1'b0;
    result.table_id = TABLE_INSTRUMENT;
    result.first_index = 0;
    result.entry_count = 0;
    result.entry_beats = 1;
    for (int table_number = 0; table_number < TABLES; table_number++) begin
      table_info_t info = table_info[table_number];
      longint span = longint'(info.entries) * info.entry_bytes;
      if (longint'(address) >= info.base && longint'(address) < info.base + span) begin
        longint offset = longint'(address) - info.base;
        result.mapped = 1'b1;
        result.table_id = load_table_e'(table_number);
        result.entry_beats = int'(info.entry_bytes / 8);
        result.first_index = int'(offset / info.entry_bytes);
        result.entry_count = int'(bytes / info.entry_bytes);
        result.shape_ok = burst == BURST_INCR && size == 3'd3 && offset % info.entry_bytes == 0 &&
            bytes % info.entry_bytes == 0 &&
            offset / info.entry_bytes + bytes / info.entry_bytes <= info.entries;
      end
    end
    return result;
  endfunction

  function automatic logic [31:0] entry_address(load_table_e table_id, int index);
    table_info_t info = table_info[int'(table_id)];
    return 32'(info.base + longint'(index) * info.entry_bytes);
  endfunction

  // SHADOW MEMORY
  // Stands in for the table units. An entry never written reads as a fixed
  // pattern of its table, bank and index.
  logic [LOAD_ENTRY_W-1:0] memory[longint];

  function automatic longint memory_key(load_table_e table_id, logic bank, int index);
    return (longint'(table_id) << 20) | (longint'(bank) << 17) | longint'(index);
  endfunction

  function automatic logic [LOAD_ENTRY_W-1:0] memory_read(load_table_e table_id, logic bank,
                                                          int index);
    logic [LOAD_ENTRY_W-1:0] pattern;
    longint key = memory_key(table_id, bank, index);
    if (memory.exists(key)) return memory[key];
    for (int word = 0; word < LOAD_ENTRY_W / 64; word++) begin
      pattern[word*64+:64] = {32'(key), 16'(word), 16'hA5C3};
    end
    return pattern;
  endfunction

  // BURSTS
  typedef struct {
    logic [3:0]  id;
    logic [31:0] address;
    logic [7:0]  length;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [63:0] data[$];
    logic [7:0]  strobe[$];
  } write_burst_t;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] address;
    logic [7:0]  length;
    logic [2:0]  size;
    logic [1:0]  burst;
  } read_burst_t;

  typedef struct {
    load_table_e             table_id;
    logic                    bank;
    int                      index;
    logic [LOAD_ENTRY_W-1:0] data;
    int                      beats;
  } entry_write_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } read_beat_t;

  typedef struct {
    load_table_e table_id;
    logic        bank;
    int          index;
  } entry_read_t;

  typedef struct {
    longint      due;
    load_table_e table_id;
    logic        bank;
    int          index;
  } pending_return_t;

  // MASTER STATE
  write_burst_t write_plan[$];
  read_burst_t read_plan[$];
  write_burst_t write_current;
  bit write_busy;
  bit aw_sent;
  int w_sent;
  bit w_presenting;
  read_burst_t read_current;
  bit read_busy;
  bit ar_sent;
  int b_ready_percent;
  int r_ready_percent;
  int w_valid_percent;

  // MODEL STATE
  longint cycle;
  longint total_cycles;
  bit model_write_open;
  bit model_write_data_open;
  bit model_b_pending;
  decoded_t write_decoded;
  logic [3:0] write_id;
  int write_beats_seen;
  logic [LOAD_ENTRY_W-1:0] write_entry_data;
  bit write_entry_strobes_ok;
  bit write_entry_error;
  int write_entry_number;
  entry_write_t expected_writes[$];
  bit model_read_open;
  read_beat_t expected_beats[$];
  entry_read_t expected_reads[$];
  pending_return_t pending_returns[$];
  longint commit_requests[$];
  longint last_take;
  bit any_take;
  logic model_active;
  bit writes_only_to_shadow;

  // COVERAGE COUNTS
  int unsigned entries_written;
  int unsigned entries_refused;
  int unsigned okay_bursts;
  int unsigned slverr_bursts;
  int unsigned decerr_bursts;
  int unsigned read_okay_bursts;
  int unsigned read_error_bursts;
  int unsigned beats_read;
  int unsigned commits_taken;
  int unsigned drain_holds;
  int unsigned held_commits;
  int unsigned commits_refused;
  int unsigned full_take_requests;

  // RANDOM DATA
  function automatic logic [LOAD_ENTRY_W-1:0] random_entry_bits();
    logic [LOAD_ENTRY_W-1:0] value;
    for (int word = 0; word < LOAD_ENTRY_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LOAD_ENTRY_W-1:0] random_garbage();
    return random_entry_bits();
  endfunction

  // CYCLE MODEL
  localparam int PENDING_COMMITS = 3;  // requests the bank can hold
  bit model_commit_ready;
  bit model_full_take;  // a full count gives a commit in this cycle
  bit current_request_taken;  // the request of this cycle was taken at once
  bit model_commit_eligible;  // nothing holds a commit back in this cycle
  bit model_take_waiting;  // a queued request is taken in this cycle
  int unsigned same_cycle_takes;

  function automatic bit in_drain(longint at_cycle);
    return any_take && at_cycle >= last_take && at_cycle < last_take + DRAIN_CYCLES;
  endfunction

  function automatic int requests_before(longint at_cycle);
    int count = 0;
    foreach (commit_requests[index]) if (commit_requests[index] < at_cycle) count++;
    return count;
  endfunction

  task automatic check_cycle();
    bit ready_enable;
    bit expected_take;
    bit expected_awready;
    bit expected_arready;
    bit expected_wready;

    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || commit) begin
        $fatal(1, "port active during reset");
      end
      return;
    end
    ready_enable = cycle >= 1;

    // commit
    // Ready counts only the requests already queued. A request raised in
    // this cycle after the check is taken at once when nothing holds it back
    // (request_commit checks that).
    model_commit_eligible = ready_enable && !init_active && !model_write_open &&
        !(any_take && cycle < last_take + DRAIN_CYCLES);
    expected_take = model_commit_eligible && requests_before(cycle) != 0;
    model_take_waiting = expected_take;
    if (commit !== expected_take) begin
      $fatal(1, "cycle %0d: commit %b, expected %b (requests %0d, write open %b, last take %0d)",
             cycle, commit, expected_take, requests_before(cycle), model_write_open, last_take);
    end
    if (active_bank !== model_active) begin
      $fatal(1, "cycle %0d: active bank %b, expected %b", cycle, active_bank, model_active);
    end
    if (commit_busy !== (requests_before(
            cycle
        ) != 0 || (any_take && cycle < last_take + DRAIN_CYCLES))) begin
      $fatal(1, "cycle %0d: commit_busy %b", cycle, commit_busy);
    end

    // A full count still takes a request in the cycle a commit leaves it
    model_commit_ready = requests_before(cycle) < PENDING_COMMITS || expected_take;
    model_full_take = requests_before(cycle) == PENDING_COMMITS && expected_take;
    if (commit_ready !== model_commit_ready) begin
      $fatal(1, "cycle %0d: commit_ready %b with %0d pending, take %b", cycle, commit_ready,
             requests_before(cycle), expected_take);
    end
    current_request_taken = 1'b0;
    if (expected_take) begin
      if (requests_before(cycle) != 0) void'(commit_requests.pop_front());
      else current_request_taken = 1'b1;
      if (any_take && cycle == last_take + DRAIN_CYCLES) held_commits++;
      last_take = cycle;
      any_take  = 1'b1;
      commits_taken++;
    end

    // ready signals
    expected_awready = ready_enable && !init_active && !model_write_open &&
        requests_before(cycle) == 0 && !in_drain(cycle);
    expected_arready = ready_enable && !init_active && !model_read_open && !in_drain(cycle);
    expected_wready = model_write_data_open;
    if (awready !== expected_awready || arready !== expected_arready ||
        wready !== expected_wready) begin
      $fatal(1, "cycle %0d: ready aw %b ar %b w %b, expected %b %b %b", cycle, awready, arready,
             wready, expected_awready, expected_arready, expected_wready);
    end
    if (in_drain(cycle) && (awvalid || arvalid)) drain_holds++;
    if (bvalid !== model_b_pending) begin
      $fatal(1, "cycle %0d: bvalid %b, expected %b", cycle, bvalid, model_b_pending);
    end
    if (rvalid && !model_read_open) $fatal(1, "cycle %0d: rvalid outside a read burst", cycle);

    // load bus
    if (load_write.valid) begin
      entry_write_t expected;
      logic [LOAD_ENTRY_W-1:0] mask;
      if (expected_writes.size() == 0) $fatal(1, "cycle %0d: unexpected load write", cycle);
      expected = expected_writes.pop_front();
      mask = '1;
      mask = mask >> (LOAD_ENTRY_W - expected.beats * 64);
      if (load_write.table_id !== expected.table_id || load_write.bank !== expected.bank ||
          int'(load_write.index) != expected.index ||
          (load_write.data & mask) !== (expected.data & mask)) begin
        $fatal(1,
               "cycle %0d: load write table %0d bank %0d index %0d, expected %0d %0d %0d or data",
               cycle, load_write.table_id, load_write.bank, load_write.index, expected.table_id,
               expected.bank, expected.index);
      end
      if (expected.bank == model_active) $fatal(1, "cycle %0d: write to the active bank", cycle);
      if (any_take && cycle > last_take && cycle < last_take + DRAIN_CYCLES) begin
        $fatal(1, "cycle %0d: load write while draining", cycle);
      end
      entries_written++;
    end
    if (load_read.valid) begin
      entry_read_t expected;
      if (expected_reads.size() == 0) $fatal(1, "cycle %0d: unexpected load read", cycle);
      expected = expected_reads.pop_front();
      expected.bank = !model_active;
      if (load_read.table_id !== expected.table_id || load_read.bank !== expected.bank ||
          int'(load_read.index) != expected.index) begin
        $fatal(1, "cycle %0d: load read table %0d bank %0d index %0d, expected %0d %0d %0d", cycle,
               load_read.table_id, load_read.bank, load_read.index, expected.table_id,
               expected.bank, expected.index);
      end
      if (any_take && cycle > last_take && cycle < last_take + DRAIN_CYCLES) begin
        $fatal(1, "cycle %0d: load read while draining", cycle);
      end
      if (load_write.valid) $fatal(1, "cycle %0d: load read and write together", cycle);
    end
  endtask

  // Records the handshakes of the current cycle.
  task automatic settle_cycle();
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    bit ar_fire;
    bit r_fire;
    if (!rst_n) return;

    aw_fire = awvalid && awready;
    w_fire  = wvalid && wready;
    b_fire  = bvalid && bready;
    ar_fire = arvalid && arready;
    r_fire  = rvalid && rready;

    if (commit && cycle == last_take) model_active = !model_active;

    if (load_write.valid) begin
      longint key = memory_key(load_write.table_id, load_write.bank, int'(load_write.index));
      memory[key] = load_write.data;
    end
    if (load_read.valid) begin
      pending_return_t pending;
      pending.due = cycle + READBACK_DELAY;
      pending.table_id = load_read.table_id;
      pending.bank = load_read.bank;
      pending.index = int'(load_read.index);
      pending_returns.push_back(pending);
    end

    if (aw_fire) begin
      write_decoded = decode(awaddr, awlen, awsize, awburst);
      write_id = awid;
      write_beats_seen = 0;
      write_entry_number = 0;
      write_entry_strobes_ok = 1'b1;
      write_entry_error = 1'b0;
      model_write_open = 1'b1;
      model_write_data_open = 1'b1;
      aw_sent = 1'b1;
    end

    if (w_fire) begin
      if (write_decoded.mapped && write_decoded.shape_ok) begin
        int beat = write_beats_seen % write_decoded.entry_beats;
        write_entry_data[beat*64+:64] = wdata;
        if (wstrb != 8'hFF) write_entry_strobes_ok = 1'b0;
        if (beat == write_decoded.entry_beats - 1) begin
          int exponent = int'(exponent_t'(write_entry_data[28:24]));
          bit exponent_ok = write_decoded.table_id != TABLE_INSTRUMENT ||
              (exponent >= -9 && exponent <= 0);
          if (write_entry_strobes_ok && exponent_ok) begin
            expected_writes.push_back('{table_id: write_decoded.table_id, bank: !model_active,
                                      index: write_decoded.first_index + write_entry_number,
                                      data: write_entry_data, beats: write_decoded.entry_beats});
          end else begin
            write_entry_error = 1'b1;
            entries_refused++;
          end
          write_entry_number++;
          write_entry_strobes_ok = 1'b1;
        end
      end
      write_beats_seen++;
      w_sent++;
      w_presenting = 1'b0;
      if (write_beats_seen == int'(write_current.length) + 1) begin
        model_write_data_open = 1'b0;
        model_b_pending = 1'b1;
      end
    end

    if (b_fire) begin
      logic [1:0] expected_resp = !write_decoded.mapped ? RESP_DECERR :
          (!write_decoded.shape_ok || write_entry_error) ? RESP_SLVERR : RESP_OKAY;
      if (bid !== write_id || bresp !== expected_resp) begin
        $fatal(1, "cycle %0d: B id %0h resp %0d, expected %0h %0d", cycle, bid, bresp, write_id,
               expected_resp);
      end
      if (expected_writes.size() != 0) $fatal(1, "cycle %0d: B before the last load write", cycle);
      case (expected_resp)
        RESP_OKAY: okay_bursts++;
        RESP_SLVERR: slverr_bursts++;
        default: decerr_bursts++;
      endcase
      model_write_open = 1'b0;
      model_b_pending = 1'b0;
      write_busy = 1'b0;
    end

    if (ar_fire) begin
      decoded_t decoded = decode(araddr, arlen, arsize, arburst);
      logic [1:0] resp = !decoded.mapped ? RESP_DECERR :
          !decoded.shape_ok ? RESP_SLVERR : RESP_OKAY;
      model_read_open = 1'b1;
      for (int beat = 0; beat <= int'(arlen); beat++) begin
        read_beat_t expected;
        expected.id   = arid;
        expected.resp = resp;
        expected.last = beat == int'(arlen);
        expected.data = '0;
        if (resp == RESP_OKAY) begin
          int entry = beat / decoded.entry_beats;
          logic [LOAD_ENTRY_W-1:0] contents = memory_read(
              decoded.table_id, !model_active, decoded.first_index + entry
          );
          expected.data = contents[(beat%decoded.entry_beats)*64+:64];
        end
        expected_beats.push_back(expected);
      end
      if (resp == RESP_OKAY) begin
        for (int entry = 0; entry < decoded.entry_count; entry++) begin
          expected_reads.push_back('{table_id: decoded.table_id, bank: !model_active,
                                   index: decoded.first_index + entry});
        end
        read_okay_bursts++;
      end else begin
        read_error_bursts++;
      end
      ar_sent = 1'b1;
    end

    if (r_fire) begin
      read_beat_t expected;
      if (expected_beats.size() == 0) $fatal(1, "cycle %0d: R beat not expected", cycle);
      expected = expected_beats.pop_front();
      if (rid !== expected.id || rdata !== expected.data || rresp !== expected.resp ||
          rlast !== expected.last) begin
        $fatal(1, "cycle %0d: R id %0h data %h resp %0d last %b, expected %0h %h %0d %b", cycle,
               rid, rdata, rresp, rlast, expected.id, expected.data, expected.resp, expected.last);
      end
      beats_read++;
      if (expected.last) begin
        model_read_open = 1'b0;
        read_busy = 1'b0;
        if (expected_reads.size() != 0) $fatal(1, "cycle %0d: read burst ended early", cycle);
      end
    end

    if (commit_request && !current_request_taken) commit_requests.push_back(cycle);
  endtask

  // MASTER
  task automatic drive_master();
    // write address and data
    if (!write_busy && write_plan.size() != 0 && ($urandom_range(0, 3) != 0 || init_active)) begin
      write_current = write_plan.pop_front();
      write_busy = 1'b1;
      aw_sent = 1'b0;
      w_sent = 0;
      w_presenting = 1'b0;
    end
    awvalid = write_busy && !aw_sent;
    awid = write_current.id;
    awaddr = write_current.address;
    awlen = write_current.length;
    awsize = write_current.size;
    awburst = write_current.burst;
    if (write_busy && w_sent <= int'(write_current.length) && (w_presenting || $urandom_range(
            0, 99
        ) < w_valid_percent)) begin
      w_presenting = 1'b1;
      wvalid = 1'b1;
      wdata = write_current.data[w_sent];
      wstrb = write_current.strobe[w_sent];
      wlast = w_sent == int'(write_current.length);
    end else begin
      wvalid = 1'b0;
      wdata  = {$urandom, $urandom};
      wstrb  = 8'($urandom);
      wlast  = 1'($urandom);
    end
    bready = $urandom_range(0, 99) < b_ready_percent;

    // read address
    if (!read_busy && read_plan.size() != 0 && ($urandom_range(0, 3) != 0 || init_active)) begin
      read_current = read_plan.pop_front();
      read_busy = 1'b1;
      ar_sent = 1'b0;
    end
    arvalid = read_busy && !ar_sent;
    arid = read_current.id;
    araddr = read_current.address;
    arlen = read_current.length;
    arsize = read_current.size;
    arburst = read_current.burst;
    rready = $urandom_range(0, 99) < r_ready_percent;
  endtask

  task automatic drive_returns();
    instrument_read_data = random_garbage();
    account_read_data = random_garbage();
    while (pending_returns.size() != 0 && pending_returns[0].due == cycle) begin
      pending_return_t pending = pending_returns.pop_front();
      logic [LOAD_ENTRY_W-1:0] contents = memory_read(
          pending.table_id, pending.bank, pending.index
      );
      if (pending.table_id == TABLE_INSTRUMENT || pending.table_id == TABLE_TICK_BAND) begin
        instrument_read_data = contents;
      end else begin
        account_read_data = contents;
      end
    end
  endtask

  // Ends the current cycle and starts the next.
  task automatic step();
    #1;
    settle_cycle();
    @(negedge clk);
    cycle++;
    total_cycles++;
    if (total_cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog after %0d cycles", total_cycles);
    init_active = rst_n && cycle < INIT_CYCLES;
    commit_request = 1'b0;
    drive_returns();
    #1;
    check_cycle();
    drive_master();
  endtask

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (write_plan.size() != 0 || write_busy || read_plan.size() != 0 || read_busy) begin
      step();
      guard++;
      if (guard > 20000) $fatal(1, "master did not finish");
    end
  endtask

  // BURST BUILDERS
  function automatic write_burst_t good_write(load_table_e table_id, int index, int entry_count);
    write_burst_t burst;
    int beats = int'(table_info[int'(table_id)].entry_bytes / 8);
    burst.id = 4'($urandom);
    burst.address = entry_address(table_id, index);
    burst.length = 8'(entry_count * beats - 1);
    burst.size = 3'd3;
    burst.burst = BURST_INCR;
    for (int entry = 0; entry < entry_count; entry++) begin
      logic [LOAD_ENTRY_W-1:0] bits = random_entry_bits();
      if (table_id == TABLE_INSTRUMENT) begin
        int exponent = -int'($urandom_range(0, 9));
        bits[28:24] = 5'(exponent);
      end
      for (int beat = 0; beat < beats; beat++) begin
        burst.data.push_back(bits[beat*64+:64]);
        burst.strobe.push_back(8'hFF);
      end
    end
    return burst;
  endfunction

  function automatic load_table_e random_table();
    return load_table_e'($urandom_range(0, TABLES - 1));
  endfunction

  function automatic int max_entries(load_table_e table_id);
    return 256 / int'(table_info[int'(table_id)].entry_bytes / 8);
  endfunction

  function automatic write_burst_t random_good_write_in(load_table_e table_id);
    int count = $urandom_range(1, ($urandom_range(0, 3) == 0) ? max_entries(table_id) : 3);
    int index = $urandom_range(0, int'(table_info[int'(table_id)].entries) - count);
    if ($urandom_range(0, 4) == 0) index = int'(table_info[int'(table_id)].entries) - count;
    return good_write(table_id, index, count);
  endfunction

  function automatic write_burst_t random_good_write();
    return random_good_write_in(random_table());
  endfunction

  function automatic load_table_e other_table(load_table_e table_id);
    return load_table_e'((int'(table_id) + $urandom_range(1, TABLES - 1)) % TABLES);
  endfunction

  function automatic read_burst_t read_of(logic [31:0] address, int beats);
    read_burst_t burst;
    burst.id = 4'($urandom);
    burst.address = address;
    burst.length = 8'(beats - 1);
    burst.size = 3'd3;
    burst.burst = BURST_INCR;
    return burst;
  endfunction

  function automatic read_burst_t read_back(write_burst_t written);
    return read_of(written.address, int'(written.length) + 1);
  endfunction

  // Every error class, in turn.
  function automatic write_burst_t error_write(int kind);
    write_burst_t burst = random_good_write();
    load_table_e table_id;
    int beats;
    case (kind)
      0: begin  // unmapped addresses
        logic [31:0] unmapped[6] = '{
            32'h0041_0000,
            32'h0058_0000,
            32'h0061_0000,
            32'h0070_4000,
            32'h0080_0000,
            32'hFFFF_FFC0
        };
        burst.address = unmapped[$urandom_range(0, 5)];
      end
      1: burst.burst = ($urandom_range(0, 1) == 0) ? BURST_FIXED : BURST_WRAP;
      2: burst.size = 3'($urandom_range(0, 2));
      3: burst.address = burst.address + 32'(8 * $urandom_range(1, 3));  // inside an entry
      4: begin  // not a whole number of entries
        burst.length = burst.length - 8'd1;
        void'(burst.data.pop_back());
        void'(burst.strobe.pop_back());
      end
      5: begin  // runs past the end of its table
        burst = good_write(TABLE_FIRM, FIRMS - 1, 1);
        burst.length = 8'd15;
        for (int beat = 0; beat < 8; beat++) begin
          burst.data.push_back({$urandom, $urandom});
          burst.strobe.push_back(8'hFF);
        end
      end
      6: begin  // one partial strobe in one entry
        int beat = $urandom_range(0, int'(burst.length));
        burst.strobe[beat] = 8'hFF ^ (8'h1 << $urandom_range(0, 7));
      end
      default: begin  // exponent above zero or below -9 in one entry
        int entries;
        int exponent = $urandom_range(
            0, 1
        ) != 0 ? int'($urandom_range(
            1, 15
        )) : -int'($urandom_range(
            10, 16
        ));
        burst =
            good_write(TABLE_INSTRUMENT, $urandom_range(0, INSTRUMENTS - 4), $urandom_range(1, 3));
        entries = (int'(burst.length) + 1) / 8;
        burst.data[8*$urandom_range(0, entries-1)][28:24] = 5'(exponent);
      end
    endcase
    return burst;
  endfunction

  function automatic read_burst_t error_read(int kind);
    read_burst_t burst = read_back(random_good_write());
    case (kind)
      0: burst.address = 32'h0090_0000 + 32'(64 * $urandom_range(0, 100));
      1: burst.burst = BURST_FIXED;
      2: burst.size = 3'd2;
      3: burst.address = burst.address + 32'd8;
      default: burst.length = burst.length - 8'd1;
    endcase
    return burst;
  endfunction

  // SCENARIOS
  task automatic reset_device(int hold_cycles);
    rst_n = 1'b0;
    write_plan.delete();
    read_plan.delete();
    write_busy = 1'b0;
    read_busy = 1'b0;
    aw_sent = 1'b0;
    w_presenting = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    model_write_open = 1'b0;
    model_write_data_open = 1'b0;
    model_b_pending = 1'b0;
    model_read_open = 1'b0;
    expected_writes.delete();
    expected_beats.delete();
    expected_reads.delete();
    pending_returns.delete();
    commit_requests.delete();
    any_take = 1'b0;
    last_take = 0;
    model_active = 1'b0;
    repeat (hold_cycles) step();
    @(posedge clk);
    rst_n <= 1'b1;
    cycle = -1;
    step();
  endtask

  // The register map asks only while the bank can queue the request
  task automatic request_commit();
    if (model_commit_ready) begin
      commit_request = 1'b1;
      if (model_full_take) full_take_requests++;
      if (model_commit_eligible && !model_take_waiting) begin
        #1;
        if (!commit || !commit_busy) begin
          $fatal(1, "cycle %0d: request not taken in its own cycle", cycle);
        end
        current_request_taken = 1'b1;
        if (any_take && cycle == last_take + DRAIN_CYCLES) held_commits++;
        last_take = cycle;
        any_take  = 1'b1;
        commits_taken++;
        same_cycle_takes++;
      end
    end else begin
      commits_refused++;
    end
  endtask

  // Bursts waiting from before the end of the sweep go in its first cycle.
  task automatic init_sweep();
    while (cycle < INIT_CYCLES - 6) step();
    write_plan.push_back(random_good_write_in(TABLE_INSTRUMENT));
    read_plan.push_back(read_of(entry_address(TABLE_ACCOUNT, 0), 16));
    while (cycle < INIT_CYCLES) step();
    if (!(awvalid && awready && arvalid && arready)) begin
      $fatal(1, "cycle %0d: bursts not taken in the first cycle after the sweep", cycle);
    end
    wait_idle();
  endtask

  // A read and a write of one entry both in flight complete in a free order,
  // so a write that may overlap a queued read goes to another table.
  task automatic random_traffic(int bursts, bit with_commits);
    load_table_e read_table = TABLE_INSTRUMENT;
    repeat (bursts) begin
      int choice = $urandom_range(0, 99);
      bit read_pending = read_busy || read_plan.size() != 0;
      if (choice < 45) begin
        write_burst_t burst = read_pending ? random_good_write_in(
            other_table(read_table)
        ) : random_good_write();
        write_plan.push_back(burst);
        wait_idle();
        read_plan.push_back(read_back(burst));
        read_table = decode(burst.address, burst.length, burst.size, burst.burst).table_id;
      end else if (choice < 60) begin
        // strobe and exponent errors still write the other entries
        if (read_pending) wait_idle();
        write_plan.push_back(error_write($urandom_range(0, 7)));
      end else if (choice < 70) begin
        read_plan.push_back(error_read($urandom_range(0, 4)));
      end else if (choice < 85) begin
        wait_idle();
        read_table = random_table();
        read_plan.push_back(read_back(random_good_write_in(read_table)));
        write_plan.push_back(random_good_write_in(other_table(read_table)));
      end else if (with_commits) begin
        wait_idle();
        request_commit();
        step();
        write_plan.push_back(random_good_write());
      end
      run_cycles($urandom_range(0, 6));
    end
    wait_idle();
  endtask

  // A commit requested during a write burst waits for its response, a second
  // request during the drain is taken right after it, and a write offered
  // during the drain is taken in its first cycle after.
  task automatic commit_test();
    longint take_cycle;
    write_burst_t burst;
    wait_idle();
    run_cycles(int'(DRAIN_CYCLES));
    b_ready_percent = 100;
    w_valid_percent = 100;
    burst = good_write(TABLE_ACCOUNT, 10, 4);
    write_plan.push_back(burst);
    while (!model_write_open) step();
    request_commit();
    step();
    while (!commit) step();
    take_cycle = cycle;
    request_commit();
    write_plan.push_back(good_write(TABLE_GROUP, 7, 2));
    read_plan.push_back(read_back(burst));
    step();
    while (cycle < take_cycle + DRAIN_CYCLES) begin
      if (awready || arready) $fatal(1, "cycle %0d: ready during the drain", cycle);
      step();
    end
    if (!commit) $fatal(1, "cycle %0d: second commit not taken after the drain", cycle);
    take_cycle = cycle;
    while (cycle < take_cycle + DRAIN_CYCLES) step();
    if (!(awready && arready)) $fatal(1, "cycle %0d: bursts held after the drain", cycle);
    wait_idle();
    b_ready_percent = 70;
    w_valid_percent = 80;

    // two requests while one is pending
    write_plan.push_back(good_write(TABLE_INSTRUMENT, 100, 8));
    while (!model_write_open) step();
    request_commit();
    step();
    request_commit();
    step();
    wait_idle();
    run_cycles(3 * int'(DRAIN_CYCLES));
  endtask

  // Three requests held behind a write burst fill the count, so ready drops
  // until the first of them is taken, and a request in that cycle is queued.
  task automatic commit_full_test();
    w_valid_percent = 10;
    b_ready_percent = 100;
    write_plan.push_back(good_write(TABLE_ACCOUNT, 300, 8));
    while (!model_write_open) step();
    repeat (PENDING_COMMITS) begin
      if (!commit_ready) $fatal(1, "cycle %0d: commit not ready below the full count", cycle);
      request_commit();
      step();
    end
    if (commit_ready || commit) $fatal(1, "cycle %0d: commit ready with a full count", cycle);
    request_commit();
    step();
    if (requests_before(cycle) != PENDING_COMMITS) $fatal(1, "refused request was counted");
    while (!commit) begin
      if (commit_ready) $fatal(1, "cycle %0d: commit ready while full and not taking", cycle);
      step();
    end
    if (!commit_ready) $fatal(1, "cycle %0d: commit not ready in the cycle of a take", cycle);
    request_commit();
    step();
    w_valid_percent = 80;
    b_ready_percent = 70;
    while (commit_busy) step();
    if (commits_refused == 0 || full_take_requests == 0) $fatal(1, "full count not exercised");
  endtask

  task automatic mid_burst_reset();
    write_plan.push_back(good_write(TABLE_ACCOUNT, 200, 8));
    read_plan.push_back(read_of(entry_address(TABLE_INSTRUMENT, 50), 64));
    run_cycles(30);
    // an edge on rst_n, so the asynchronous resets take effect at once
    #1;
    reset_device(3);
    init_sweep();
  endtask

  // MAIN
  initial begin
    table_info[0] = '{base: 64'h0000_0000, entry_bytes: 64, entries: longint'(INSTRUMENTS)};
    table_info[1] = '{
        base: 64'h0040_0000,
        entry_bytes: 32,
        entries: longint'(TICK_TABLES * TICK_BANDS)
    };
    table_info[2] = '{base: 64'h0050_0000, entry_bytes: 128, entries: longint'(ACCOUNTS)};
    table_info[3] = '{base: 64'h0060_0000, entry_bytes: 64, entries: longint'(GROUPS)};
    table_info[4] = '{base: 64'h0070_0000, entry_bytes: 64, entries: longint'(FIRMS)};

    cycle = 0;
    total_cycles = 0;
    b_ready_percent = 70;
    r_ready_percent = 70;
    w_valid_percent = 80;
    init_active = 1'b0;
    commit_request = 1'b0;
    write_busy = 1'b0;
    read_busy = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    instrument_read_data = '0;
    account_read_data = '0;

    reset_device(3);
    init_sweep();
    random_traffic(150, 1'b0);
    for (int kind = 0; kind < 8; kind++) begin
      write_plan.push_back(error_write(kind));
      wait_idle();
    end
    for (int kind = 0; kind < 5; kind++) begin
      read_plan.push_back(error_read(kind));
      wait_idle();
    end
    commit_test();
    commit_full_test();
    b_ready_percent = 30;
    r_ready_percent = 30;
    random_traffic(150, 1'b1);
    b_ready_percent = 90;
    r_ready_percent = 90;
    w_valid_percent = 100;
    random_traffic(150, 1'b1);
    mid_burst_reset();
    b_ready_percent = 70;
    r_ready_percent = 70;
    w_valid_percent = 80;
    random_traffic(150, 1'b1);
    wait_idle();
    run_cycles(2 * int'(DRAIN_CYCLES));

    if (okay_bursts < 150 || slverr_bursts < 30 || decerr_bursts < 5 || read_okay_bursts < 150 ||
        read_error_bursts < 30 || entries_refused < 10 || commits_taken < 20 ||
        drain_holds < 10 || held_commits < 1 || entries_written < 500) begin
      $display("okay %0d slverr %0d decerr %0d reads %0d/%0d refused %0d", okay_bursts,
               slverr_bursts, decerr_bursts, read_okay_bursts, read_error_bursts, entries_refused);
      $fatal(1, "too little checked: commits %0d holds %0d held %0d writes %0d", commits_taken,
             drain_holds, held_commits, entries_written);
    end
    $display("okay %0d slverr %0d decerr %0d reads %0d/%0d refused %0d commits %0d beats %0d",
             okay_bursts, slverr_bursts, decerr_bursts, read_okay_bursts, read_error_bursts,
             entries_refused, commits_taken, beats_read);
    $display("commit requests refused %0d, queued while full in a take cycle %0d", commits_refused,
             full_take_requests);
    $display("commits taken in their own request cycle %0d", same_cycle_takes);
    if (same_cycle_takes == 0) $fatal(1, "no commit taken in its own request cycle");
    $display("TEST PASSED");
    $finish;
  end

endmodule

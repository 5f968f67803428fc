// included in the body of tb_regs

// per-seq sector state and held records of the model
int seq_zone[8];
int seq_gen[8];
bit seq_started[8];
bit seq_done[8];
bit seq_clash[8];
int seq_code[8];
int seq_done_cycle[8];
bit held_valid[4];
int held_seq[4];
int held_cycle[4];
record_t held_record[4];
int applied_count = 0;
int discarded_count = 0;
bit trace = $test$plusargs("trace");

function automatic int gen_of(int zone);
  return (model[A_ZONE_GEN] >> (8 * zone)) & 'hff;
endfunction

function automatic void model_irq(int bits);
  model[A_IRQ_RAW] = model[A_IRQ_RAW] | bits;
  model[A_IRQ_STATUS] = model[A_IRQ_RAW] & model[A_IRQ_MASK];
endfunction

function automatic void model_copy(int zone);
  if (ns_written[zone]) begin
    ns_records_set(zone, 0);
    ns_epoch[zone] = (ns_epoch[zone] + 1) % 8;
  end
  ns_written[zone] = 0;
  foreach (reg_address[i]) begin
    int a = reg_address[i];
    if (a >= staging(zone, 0) && a < staging(zone, 'h100)) model[a+'h400] = model[a];
  end
  model[A_ZONE_GEN] = (model[A_ZONE_GEN] & ~('hff << (8 * zone))) |
      (((gen_of(zone) + 1) & 'hff) << (8 * zone));
  model[A_ZONE_UPDATE] = model[A_ZONE_UPDATE] & ~(1 << zone);
endfunction

// decide the held records whose decision cycle is before now, or at now
// when no copy of their zone happens at now
function automatic void model_settle(int now, int copy_zone);
  for (int u = 0; u < 4; u++) begin
    int s;
    int decision;
    if (!held_valid[u]) continue;
    s = held_seq[u];
    if (!seq_done[s]) continue;
    decision = ((held_cycle[u] > seq_done_cycle[s]) ? held_cycle[u] : seq_done_cycle[s]) + 1;
    if (decision > now) continue;
    held_valid[u] = 0;
    if (trace)
      $display("model cycle %0d: unit %0d seq %0d decided in %0d, zone %0d code %0d gen %0d/%0d", now,
               u, s, decision, seq_zone[s], seq_code[s], seq_gen[s], gen_of(seq_zone[s]));
    if (decision == now && copy_zone == seq_zone[s]) begin
      discarded_count++;
      continue;
    end
    // after a start that found the seq without a result no noise record of it is applied
    if (((model[A_CTRL] >> u) & 1) && seq_code[s] == 0 && seq_gen[s] == gen_of(seq_zone[s]) &&
        !(u == 3 && seq_clash[s])) begin
      model_apply(u, seq_zone[s], held_record[u]);
      applied_count++;
    end else begin
      discarded_count++;
    end
  end
endfunction

// one cycle of sector inputs in the order the block resolves them: decisions
// and the copy, then records, results and the sector table
function automatic void model_step(int now, bit start_on, int start_zone, int start_seq,
                                  bit result_on, int result_seq, int result_code,
                                  int record_unit, int record_seq, record_t r);
  bit copy = start_on && ((model[A_ZONE_UPDATE] >> start_zone) & 1);
  bit seq_overrun;
  if (trace)
    $display("model cycle %0d: start %0d zone %0d seq %0d copy %0d, result %0d seq %0d code %0d, record unit %0d seq %0d",
             now, start_on, start_zone, start_seq, copy, result_on, result_seq, result_code,
             record_unit, record_seq);
  model_settle(now, copy ? start_zone : -1);
  if (copy) model_copy(start_zone);

  // held records that a new record or a restarted seq ends
  for (int u = 0; u < 4; u++) begin
    bit replaced = (u == record_unit) && !(start_on && record_seq == start_seq);
    bit restarted = start_on && held_seq[u] == start_seq;
    if (held_valid[u] && (replaced || restarted)) begin
      held_valid[u] = 0;
      discarded_count++;
      model_irq(1 << IRQ_WB_OVERRUN);
    end
  end
  if (record_unit >= 0) begin
    if (start_on && record_seq == start_seq) begin
      discarded_count++;
      model_irq(1 << IRQ_WB_OVERRUN);
    end else begin
      held_valid[record_unit] = 1;
      held_seq[record_unit] = record_seq;
      held_cycle[record_unit] = now;
      held_record[record_unit] = r;
    end
  end

  seq_overrun = start_on && seq_started[start_seq] && !seq_done[start_seq] &&
      !(result_on && result_seq == start_seq);
  if (result_on) begin
    seq_done[result_seq] = 1;
    seq_code[result_seq] = result_code;
    seq_done_cycle[result_seq] = now;
    model[A_LAST_RESULT] = 'h100 | (result_code << 4) | result_seq;
    model_irq((1 << IRQ_SECTOR) | ((result_code != 0) ? (1 << result_code) : 0));
    if (result_code == 1) model[A_SYNC_MISS_COUNT]++;
    if (result_code >= 2) model[A_ABORT_COUNT]++;
  end
  if (start_on) begin
    if (seq_overrun) model_irq(1 << IRQ_SEQ_OVERRUN);
    seq_clash[start_seq] = seq_overrun;
    seq_started[start_seq] = 1;
    seq_done[start_seq] = 0;
    seq_zone[start_seq] = start_zone;
    seq_gen[start_seq] = gen_of(start_zone);
    model[A_SECTOR_COUNT]++;
  end
endfunction

function automatic void model_start(int zone, int seq, int now);
  record_t none;
  model_step(now, 1, zone, seq, 0, 0, 0, -1, 0, none);
endfunction

function automatic void model_result(int seq, int code, int now);
  record_t none;
  model_step(now, 0, 0, 0, 1, seq, code, -1, 0, none);
endfunction

function automatic void model_record(int unit, int seq, record_t r, int now);
  model_step(now, 0, 0, 0, 0, 0, 0, unit, seq, r);
endfunction

// one cycle of sector inputs, from a falling edge
task automatic begin_cycle();
  if ($time != release_time) @(negedge clk);
endtask

task automatic end_cycle();
  @(negedge clk);
  sos_pulse = 0;
  res_valid = 0;
  wb_fe_valid = 0;
  wb_tr_valid = 0;
  wb_eq_valid = 0;
  wb_ns_valid = 0;
  wb_ns_reused = 0;
  ns_stat_valid = 0;
  evt = '0;
  release_time = $time;
endtask

task automatic drive_start(int zone, int seq);
  sos_pulse = 1;
  sos_zone  = zone[1:0];
  sos_seq   = seq[2:0];
  model_start(zone, seq, cycle);
endtask

task automatic drive_result(int seq, int code);
  res_valid = 1;
  res_seq   = seq[2:0];
  res_code  = code[1:0];
  model_result(seq, code, cycle);
endtask

task automatic set_record(int unit, int seq, record_t r);
  case (unit)
    0: begin
      wb_fe_valid = 1;
      wb_fe_seq = seq[2:0];
      wb_fe_vga = r.vga;
      wb_fe_offset = r.offset;
      wb_fe_dc_fine = r.dc_fine;
    end
    1: begin
      wb_tr_valid = 1;
      wb_tr_seq   = seq[2:0];
      wb_tr_freq  = r.freq;
    end
    2: begin
      wb_eq_valid = 1;
      wb_eq_seq = seq[2:0];
      wb_eq_taps = r.taps;
      wb_eq_g1 = r.g1;
      wb_eq_g2 = r.g2;
    end
    default: begin
      wb_ns_valid = 1;
      wb_ns_seq = seq[2:0];
      wb_ns_p1 = r.p1;
      wb_ns_p2 = r.p2;
      wb_ns_var = r.variance;
    end
  endcase
endtask

task automatic drive_record(int unit, int seq, record_t r);
  set_record(unit, seq, r);
  model_record(unit, seq, r, cycle);
endtask

// any mix of start, result and record in one cycle
task automatic drive_step(bit start_on, int start_zone, int start_seq, bit result_on,
                          int result_seq, int result_code, int record_unit, int record_seq,
                          record_t r);
  if (start_on) begin
    sos_pulse = 1;
    sos_zone  = start_zone[1:0];
    sos_seq   = start_seq[2:0];
  end
  if (result_on) begin
    res_valid = 1;
    res_seq   = result_seq[2:0];
    res_code  = result_code[1:0];
  end
  if (record_unit >= 0) set_record(record_unit, record_seq, r);
  model_step(cycle, start_on, start_zone, start_seq, result_on, result_seq, result_code,
             record_unit, record_seq, r);
endtask

task automatic start_sector(int zone, int seq);
  begin_cycle();
  drive_start(zone, seq);
  end_cycle();
endtask

task automatic result(int seq, int code);
  begin_cycle();
  drive_result(seq, code);
  end_cycle();
endtask

task automatic send_record(int unit, int seq, record_t r);
  begin_cycle();
  drive_record(unit, seq, r);
  end_cycle();
endtask

task automatic settle_and_check(string label);
  idle(3);
  model_settle(cycle, -1);
  check_zone_outputs(label);
  check_all(label);
endtask

function automatic void model_write(int address, logic [31:0] data, logic [3:0] strobe);
  int i = table_index(address);
  logic [31:0] byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  if (i < 0) return;
  for (int z = 0; z < 4; z++)
  if (address >= staging(z, O_NP_PRED0) && address <= staging(z, O_NP_VAR0 + 4)) ns_written[z] = 1;
  // records decided up to the access cycle still see the old enables
  if (address == A_CTRL) model_settle(cycle - 1, -1);
  case (reg_access[i])
    ACC_RW:
    model[address] = (model[address] & ~(byte_mask & reg_mask[i])) |
          (data & byte_mask & reg_mask[i]);
    ACC_W1S: model[address] = model[address] | (data & byte_mask & reg_mask[i]);
    ACC_W1C: model[address] = model[address] & ~(data & byte_mask & reg_mask[i]);
    default: ;
  endcase
  if (address == A_IRQ_RAW || address == A_IRQ_MASK)
    model[A_IRQ_STATUS] = model[A_IRQ_RAW] & model[A_IRQ_MASK];
endfunction

task automatic model_and_write(int address, logic [31:0] data, logic [3:0] strobe = 4'hf);
  write(address, data, strobe);
  model_write(address, data, strobe);
endtask

// reset, and the first access in the first cycle after it
task automatic test_reset_values();
  int errors_at_start = errors;
  logic [31:0] data;
  bit error;
  @(negedge clk);
  rst_n = 0;
  repeat (3) @(negedge clk);
  rst_n = 1;
  release_time = $time;
  apb(0, 'h000, 0, 0, data, error);
  expect_equal("ID in the first cycle after reset", data, reg_reset[table_index('h000)]);
  checks++;
  if (last_waits != 0 || error) fail("first access after reset was not zero-wait and clean");
  model_reset();
  check_all("reset values");
  check_zone_outputs("reset");
  check_cfg_outputs("reset");
  $display("test reset_values: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// every word address outside the map, and unaligned addresses
task automatic test_undefined();
  int errors_at_start = errors;
  int undefined = 0;
  logic [31:0] data;
  bit error;
  for (int address = 0; address < 'h1000; address += 4) begin
    if (table_index(address) >= 0) continue;
    undefined++;
    apb(0, address, 0, 0, data, error);
    checks++;
    if (!error) fail($sformatf("read of undefined 0x%03h gave no pslverr", address));
    expect_equal($sformatf("refused read of 0x%03h", address), data, 0);
    apb(1, address, $urandom, 4'hf, data, error);
    checks++;
    if (!error) fail($sformatf("write of undefined 0x%03h gave no pslverr", address));
  end
  foreach (reg_address[i]) begin
    int address = reg_address[i] + 1 + ($urandom % 3);
    apb(1, address, $urandom, 4'hf, data, error);
    checks++;
    if (!error) fail($sformatf("unaligned write 0x%03h gave no pslverr", address));
    apb(0, address, 0, 0, data, error);
    checks++;
    if (!error) fail($sformatf("unaligned read 0x%03h gave no pslverr", address));
  end
  $display("check: %0d undefined word addresses and %0d unaligned addresses answered pslverr",
           undefined, reg_count);
  check_all("after undefined accesses");
  $display("test undefined: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// access type of every register, with full and partial strobes
task automatic test_access();
  int errors_at_start = errors;
  logic [31:0] data;
  bit error;
  foreach (reg_address[i]) begin
    logic [31:0] value = $urandom;
    logic [ 3:0] strobe = $urandom;
    case (reg_access[i])
      ACC_RW: begin
        model_and_write(reg_address[i], value);
        check_read(reg_address[i], model[reg_address[i]], {reg_names[i], " after write"});
        model_and_write(reg_address[i], ~value, strobe);
        check_read(reg_address[i], model[reg_address[i]], $sformatf(
                   "%s after strobe %b", reg_names[i], strobe));
      end
      ACC_RO: begin
        apb(1, reg_address[i], value, 4'hf, data, error);
        checks++;
        if (!error) fail($sformatf("write of read-only %s gave no pslverr", reg_names[i]));
        check_read(reg_address[i], model[reg_address[i]], {reg_names[i], " after refused write"});
      end
      default: begin
        model_and_write(reg_address[i], 0);
      end
    endcase
  end
  model_and_write(A_COUNT_CLEAR, 'h1f);
  check_read(A_COUNT_CLEAR, 0, "COUNT_CLEAR reads zero");
  check_read(A_ZONE_UPDATE, 0, "ZONE_UPDATE after writing zero");
  idle(2);
  check_zone_outputs("after staging writes");
  check_cfg_outputs("after global writes");
  check_all("access types");
  $display("test access: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// an update bit is copied at the next sector of its zone and not before
task automatic test_update();
  int errors_at_start = errors;
  int zone = 2;
  logic [31:0] old_vga;
  logic [31:0] old_tap;
  for (int j = 0; j < 16; j++) model_and_write(staging(zone, O_TAP0 + 4 * j), $urandom);
  model_and_write(staging(zone, O_VGA_INIT), $urandom);
  model_and_write(A_ZONE_UPDATE, 1 << zone, 4'he);
  check_read(A_ZONE_UPDATE, 0, "ZONE_UPDATE after a write without byte 0");
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  check_read(A_ZONE_UPDATE, 1 << zone, "ZONE_UPDATE pending");
  start_sector(1, 0);
  settle_and_check("sector of another zone");

  // the copy is visible from the cycle after the sector start
  old_vga = model[live(zone, O_VGA_INIT)];
  old_tap = model[live(zone, O_TAP0)];
  begin_cycle();
  drive_start(zone, 1);
  #4;
  expect_equal("zone_vga_init in the sector-start cycle", 32'(zone_vga_init[7*zone+:7]), old_vga);
  expect_equal("zone_taps tap 0 in the sector-start cycle", 32'(zone_taps[12*16*zone+:12]),
               old_tap);
  end_cycle();
  #4;
  check_zone_outputs("cycle after the sector start");
  settle_and_check("after the copy");
  check_read(A_ZONE_GEN, 1 << (8 * zone), "generation after one copy");
  $display("test update: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// requests and accesses that meet a sector start
task automatic test_collisions();
  int errors_at_start = errors;
  int zone = 3;
  logic [31:0] old_tap;
  logic [31:0] data;

  // update request in the same cycle as a sector start of that zone
  model_and_write(staging(zone, O_TAP0), 'h123);
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_ZONE_UPDATE;
  pwdata = 1 << zone;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  drive_start(zone, 2);
  #4;
  checks++;
  if (!pready) fail("no pready for the racing update request");
  @(negedge clk);
  psel = 0;
  penable = 0;
  sos_pulse = 0;
  release_time = $time;
  model_write(A_ZONE_UPDATE, 1 << zone, 4'hf);
  settle_and_check("update request racing a sector start");
  check_read(A_ZONE_UPDATE, 1 << zone, "request racing a start stays pending");
  start_sector(zone, 3);
  settle_and_check("copy at the next sector start");

  // a request racing a start that copies the same zone stays pending as well
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_ZONE_UPDATE;
  pwdata = 1 << zone;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  drive_start(zone, 6);
  @(negedge clk);
  psel = 0;
  penable = 0;
  sos_pulse = 0;
  release_time = $time;
  model_write(A_ZONE_UPDATE, 1 << zone, 4'hf);
  check_read(A_ZONE_UPDATE, 1 << zone, "request racing a copy stays pending");
  start_sector(zone, 7);
  settle_and_check("second copy after a racing request");

  // staging write in the same cycle as the copy
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  old_tap = model[staging(zone, O_TAP0+4)];
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = staging(zone, O_TAP0 + 4);
  pwdata = 'h0abc;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  drive_start(zone, 4);
  @(negedge clk);
  psel = 0;
  penable = 0;
  sos_pulse = 0;
  release_time = $time;
  model_write(staging(zone, O_TAP0 + 4), 'h0abc, 4'hf);
  settle_and_check("staging write racing the copy");

  // read of the live bank in the cycle it changes, then one cycle later
  model_and_write(staging(zone, O_TAP0 + 8), 'h0555);
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  old_tap = model[live(zone, O_TAP0+8)];
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 0;
  paddr = live(zone, O_TAP0 + 8);
  drive_start(zone, 5);
  @(negedge clk);
  penable   = 1;
  sos_pulse = 0;
  #4;
  expect_equal("live read with its setup in the copy cycle", prdata, old_tap);
  @(negedge clk);
  penable = 0;
  @(negedge clk);
  penable = 1;
  #4;
  expect_equal("live read one cycle later", prdata, 'h0555);
  @(negedge clk);
  psel = 0;
  penable = 0;
  release_time = $time;
  settle_and_check("live reads around a copy");
  $display("test collisions: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// when an applied record becomes visible, in cycles
task automatic test_visibility();
  int errors_at_start = errors;
  int offsets[3][2] = '{'{0, 3}, '{3, 0}, '{2, 2}};
  model_and_write(A_CTRL, 'hf);
  foreach (offsets[k]) begin
    record_t r = random_record();
    int zone = k;
    int seq = 6 + (k % 2);
    int first_new = -1;
    int expected_first;
    if (k == 2) seq = 0;
    start_sector(zone, seq);
    if (r.vga == model[live(zone, O_VGA_INIT)][6:0]) r.vga = r.vga + 1;
    for (int t = 0; t < 10; t++) begin
      begin_cycle();
      if (t == offsets[k][0]) drive_record(0, seq, r);
      if (t == offsets[k][1]) drive_result(seq, 0);
      #4;
      if (first_new < 0 && zone_vga_init[7*zone+:7] === r.vga) first_new = t;
      end_cycle();
    end
    expected_first = ((offsets[k][0] > offsets[k][1]) ? offsets[k][0] : offsets[k][1]) + 2;
    checks++;
    if (first_new != expected_first)
      fail($sformatf(
           "record at +%0d, result at +%0d: visible at +%0d, expected +%0d",
           offsets[k][0],
           offsets[k][1],
           first_new,
           expected_first
           ));
    else
      $display(
          "check: record at +%0d and result at +%0d visible at +%0d",
          offsets[k][0],
          offsets[k][1],
          first_new
      );
  end
  settle_and_check("write-back visibility");
  $display("test visibility: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// records discarded after a staging update, a failed sector or with write-back off
task automatic test_discard();
  int errors_at_start = errors;
  int applied_before = applied_count;
  int discarded_before = discarded_count;
  record_t r;

  // staging update between the sector start and its record
  model_and_write(A_CTRL, 'hf);
  start_sector(1, 1);
  for (int j = 0; j < 16; j++) model_and_write(staging(1, O_TAP0 + 4 * j), $urandom);
  model_and_write(A_ZONE_UPDATE, 'h2);
  start_sector(1, 2);
  result(1, 0);
  send_record(2, 1, random_record());
  settle_and_check("record after a staging update");
  result(2, 0);
  send_record(2, 2, random_record());
  settle_and_check("record of the sector that took the update");

  // failed sectors
  for (int code = 1; code < 4; code++) begin
    start_sector(0, 2 + code);
    send_record(0, 2 + code, random_record());
    result(2 + code, code);
    settle_and_check($sformatf("record of a sector with result %0d", code));
  end

  // write-back off for one unit
  model_and_write(A_CTRL, 'h7);
  start_sector(2, 6);
  result(6, 0);
  send_record(3, 6, random_record());
  send_record(1, 6, random_record());
  settle_and_check("noise record with its write-back off");

  // a decision in the cycle its zone is copied
  model_and_write(A_CTRL, 'hf);
  start_sector(2, 7);
  send_record(2, 7, random_record());
  model_and_write(staging(2, O_TAP0 + 12), 'h0777);
  model_and_write(A_ZONE_UPDATE, 'h4);
  result(7, 0);
  start_sector(2, 0);
  settle_and_check("decision in the cycle of a copy");

  checks++;
  if (applied_count - applied_before != 2 || discarded_count - discarded_before != 6)
    fail($sformatf(
         "model applied %0d and discarded %0d records, expected 2 and 6",
         applied_count - applied_before,
         discarded_count - discarded_before
         ));
  $display("test discard: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// eight sectors in flight over alternating zones, with updates between them
task automatic test_in_flight();
  int errors_at_start = errors;
  int applied_before = applied_count;
  for (int round = 0; round < 6; round++) begin
    for (int s = 0; s < 8; s++) begin
      int zone = (s + round) % 4;
      if (($urandom % 4) == 0) begin
        model_and_write(staging(zone, O_TAP0 + 4 * ($urandom % 16)), $urandom);
        model_and_write(A_ZONE_UPDATE, 1 << zone);
      end
      start_sector(zone, s);
    end
    for (int s = 0; s < 8; s++) begin
      int code = (($urandom % 5) == 0) ? 1 + ($urandom % 3) : 0;
      int unit = $urandom % 4;
      if ($urandom % 2) begin
        result(s, code);
        send_record(unit, s, random_record());
      end else begin
        send_record(unit, s, random_record());
        result(s, code);
      end
      idle(1);
    end
    settle_and_check($sformatf("round %0d of eight sectors in flight", round));
  end
  checks++;
  if (applied_count - applied_before < 10)
    fail($sformatf("only %0d records applied in flight", applied_count - applied_before));
  $display("check: %0d records applied with eight sectors in flight",
           applied_count - applied_before);
  $display("test in_flight: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// a second record before the first one's result, and a seq restarted without its result
task automatic test_overrun();
  int errors_at_start = errors;
  model_and_write(A_IRQ_RAW, IRQ_ALL);
  start_sector(0, 1);
  start_sector(1, 2);
  send_record(0, 1, random_record());
  send_record(0, 2, random_record());
  result(1, 0);
  result(2, 0);
  settle_and_check("second record before the first result");
  check_read(A_IRQ_RAW, model[A_IRQ_RAW], "raw status after a record overrun");
  checks++;
  if (!model[A_IRQ_RAW][IRQ_WB_OVERRUN]) fail("model expected a write-back overrun");

  model_and_write(A_IRQ_RAW, IRQ_ALL);
  start_sector(3, 4);
  send_record(2, 4, random_record());
  start_sector(3, 4);
  result(4, 0);
  settle_and_check("seq restarted before its result");
  checks++;
  if (!model[A_IRQ_RAW][IRQ_SEQ_OVERRUN]) fail("model expected a seq overrun");
  $display("test overrun: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// a noise record after its seq was taken again: dropped by the unit with its event, or after a
// start that found the seq without a result
task automatic test_noise_seq_reuse();
  int errors_at_start = errors;
  int applied_before;
  model_and_write(A_CTRL, 'hf);
  model_and_write(A_IRQ_RAW, IRQ_ALL);
  begin_cycle();
  wb_ns_reused = 1;
  model_irq(1 << IRQ_WB_OVERRUN);
  end_cycle();
  settle_and_check("noise record dropped by the unit");
  check_read(A_IRQ_RAW, model[A_IRQ_RAW], "raw status after a dropped noise record");
  checks++;
  if (!model[A_IRQ_RAW][IRQ_WB_OVERRUN]) fail("model expected a write-back overrun");

  for (int z = 0; z < 2; z++) begin
    model_and_write(A_IRQ_RAW, IRQ_ALL);
    applied_before = applied_count;
    start_sector(0, 5);
    start_sector(1, 5);
    result(5, 0);
    send_record(3, 5, random_record());
    send_record(0, 5, random_record());
    settle_and_check("noise record of a seq started twice without a result");
    checks++;
    if (applied_count != applied_before + 1)
      fail($sformatf("%0d records applied after the second start, expected the front end's only",
                     applied_count - applied_before));
    if (!model[A_IRQ_RAW][IRQ_SEQ_OVERRUN]) fail("model expected a seq overrun");
  end

  // the next start of the seq that finds its result clears the condition
  applied_before = applied_count;
  start_sector(2, 5);
  result(5, 0);
  send_record(3, 5, random_record());
  settle_and_check("noise record after a clean restart of the seq");
  checks++;
  if (applied_count != applied_before + 1) fail("noise record after a clean restart not applied");
  $display("test noise_seq_reuse: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// raw, mask, status, clear and irq for every source
task automatic test_interrupts();
  int errors_at_start = errors;
  model_and_write(A_IRQ_MASK, 0);
  model_and_write(A_IRQ_RAW, IRQ_ALL);
  for (int source = 0; source < IRQ_SOURCES; source++) begin
    int expected_bits;
    if (!IRQ_ALL[source]) continue;
    // drive the source
    if (source == IRQ_WB_OVERRUN) begin
      start_sector(0, 5);
      send_record(0, 5, random_record());
      send_record(0, 5, random_record());
      result(5, 0);
    end else if (source == IRQ_SEQ_OVERRUN) begin
      start_sector(0, 6);
      start_sector(0, 6);
      result(6, 0);
    end else begin
      begin_cycle();
      case (source)
        IRQ_SECTOR: drive_result(0, 0);
        IRQ_SYNC_MISS, IRQ_ABORT, IRQ_ABORT_EARLY: drive_result(1, source);
        default: begin
          evt[source] = 1;
          model_irq(1 << source);
          if (source == IRQ_LLR_DROP) begin
            evt_llr_drop_tag = $urandom;
            model[A_DROP_TAGS][7:0] = evt_llr_drop_tag;
          end
          if (source == IRQ_POOL_EXHAUSTED) begin
            evt_pool_tag = $urandom;
            model[A_DROP_TAGS][15:8] = evt_pool_tag;
          end
          if (source == IRQ_AL_OVERFLOW) model[A_AL_OVERFLOW_COUNT]++;
          if (source == IRQ_LLR_OVERFLOW) model[A_LLR_OVERFLOW_COUNT]++;
          if (source == IRQ_TA) model[A_TA_COUNT]++;
          if (source == IRQ_EXT_DROP) model[A_RP_EXT_DROP_COUNT]++;
          if (source == IRQ_EXT_LENGTH) model[A_RP_EXT_LENGTH_COUNT]++;
          if (source == IRQ_REPLAY_DONE) model[A_RP_REPLAY_COUNT]++;
          if (source == IRQ_NOT_REPLAYABLE) model[A_RP_NOT_REPLAYABLE_COUNT]++;
          if (source == IRQ_NS_WITHHELD) begin
            model[A_NS_WITHHELD] = model[A_NS_WITHHELD] | (1 << ns_stat_zone);
            model[A_NS_WITHHELD_COUNT0+4*ns_stat_zone]++;
          end
        end
      endcase
      end_cycle();
    end
    idle(2);
    expected_bits = model[A_IRQ_RAW];
    checks++;
    if (!expected_bits[source]) fail($sformatf("model did not raise source %0d", source));
    check_read(A_IRQ_RAW, expected_bits, $sformatf("raw after source %0d", source));
    checks++;
    if (irq !== 1'b0) fail($sformatf("irq high with source %0d masked", source));
    model_and_write(A_IRQ_MASK, 1 << source);
    #4;
    checks++;
    if (irq !== 1'b1) fail($sformatf("irq low with source %0d unmasked", source));
    check_read(A_IRQ_STATUS, 1 << source, $sformatf("status of source %0d", source));
    model_and_write(A_IRQ_RAW, 1 << source, 4'h0);
    check_read(A_IRQ_RAW, expected_bits, "raw after a clear with no strobe");
    model_and_write(A_IRQ_RAW, IRQ_ALL);
    #4;
    checks++;
    if (irq !== 1'b0) fail($sformatf("irq high after clearing source %0d", source));
    model_and_write(A_IRQ_MASK, 0);
  end

  // an event wins over a clear in the same cycle
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_IRQ_RAW;
  pwdata = IRQ_ALL;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  evt[IRQ_ADC_GAP] = 1;
  @(negedge clk);
  psel = 0;
  penable = 0;
  evt = '0;
  release_time = $time;
  model_write(A_IRQ_RAW, IRQ_ALL, 4'hf);
  model_irq(1 << IRQ_ADC_GAP);
  check_read(A_IRQ_RAW, 1 << IRQ_ADC_GAP, "event racing a clear");
  settle_and_check("interrupts");
  $display("test interrupts: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// bits and mean square errors of the report on the ports
function automatic void model_report_values();
  model[A_NS_BITS] = 32'(ns_stat_bits);
  for (int c = 0; c < 8; c++) model[A_NS_MSE0+4*c] = 32'(ns_stat_mse[24*c+:24]);
endfunction

// noise statistics report and the asperity counter
task automatic test_noise_status();
  int errors_at_start = errors;
  for (int i = 0; i < 12; i++) begin
    begin_cycle();
    ns_stat_valid = $urandom % 3 != 0;
    ns_stat_seq = $urandom;
    ns_stat_zone = $urandom;
    ns_stat_snr = $urandom;
    ns_stat_bits = $urandom;
    for (int c = 0; c < 8; c++) ns_stat_mse[24*c+:24] = $urandom;
    evt[IRQ_TA] = $urandom;
    evt[IRQ_NS_WITHHELD] = ns_stat_valid && ($urandom % 2);
    if (evt[IRQ_NS_WITHHELD]) begin
      model[A_NS_WITHHELD] = model[A_NS_WITHHELD] | (1 << ns_stat_zone);
      model[A_NS_WITHHELD_COUNT0+4*ns_stat_zone]++;
      model_irq(1 << IRQ_NS_WITHHELD);
    end
    if (ns_stat_valid) begin
      model[A_NS_SNR] = {
        6'd0, evt[IRQ_NS_WITHHELD], 1'b1, 2'd0, ns_stat_zone, 1'b0, ns_stat_seq, ns_stat_snr
      };
      model[A_NS_BITS] = 32'(ns_stat_bits);
      for (int c = 0; c < 8; c++) model[A_NS_MSE0+4*c] = 32'(ns_stat_mse[24*c+:24]);
    end
    if (evt[IRQ_TA]) begin
      model[A_TA_COUNT]++;
      model_irq(1 << IRQ_TA);
    end
    end_cycle();
    begin_cycle();
    end_cycle();
    check_read(A_NS_SNR, model[A_NS_SNR], "NS_SNR after a report");
    check_read(A_NS_BITS, model[A_NS_BITS], "NS_BITS after a report");
    for (int c = 0; c < 8; c++)
      check_read(A_NS_MSE0 + 4 * c, model[A_NS_MSE0+4*c], $sformatf("NS_MSE%0d", c));
    check_read(A_TA_COUNT, model[A_TA_COUNT], "TA_COUNT");
    check_read(A_NS_WITHHELD, model[A_NS_WITHHELD], "NS_WITHHELD after a report");
    for (int z = 0; z < 4; z++)
      check_read(A_NS_WITHHELD_COUNT0 + 4 * z, model[A_NS_WITHHELD_COUNT0+4*z],
                 $sformatf("NS_WITHHELD_COUNT%0d", z));
  end
  settle_and_check("noise statistics status");

  // a withheld record of a zone wins over the clear of its bit, the other bits clear
  model[A_NS_WITHHELD] = 'hf;
  for (int z = 0; z < 4; z++) begin
    begin_cycle();
    ns_stat_valid = 1;
    ns_stat_zone = z[1:0];
    evt[IRQ_NS_WITHHELD] = 1;
    model[A_NS_SNR] = {6'd0, 1'b1, 1'b1, 2'd0, ns_stat_zone, 1'b0, ns_stat_seq, ns_stat_snr};
    model_report_values();
    model[A_NS_WITHHELD_COUNT0+4*z]++;
    model_irq(1 << IRQ_NS_WITHHELD);
    end_cycle();
  end
  check_read(A_NS_WITHHELD, 'hf, "NS_WITHHELD with every zone");
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_NS_WITHHELD;
  pwdata = 'hf;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  ns_stat_valid = 1;
  ns_stat_zone = 2'd2;
  evt[IRQ_NS_WITHHELD] = 1;
  @(negedge clk);
  psel = 0;
  penable = 0;
  ns_stat_valid = 0;
  evt = '0;
  release_time = $time;
  model[A_NS_SNR] = {6'd0, 1'b1, 1'b1, 2'd0, 2'd2, 1'b0, ns_stat_seq, ns_stat_snr};
  model_report_values();
  model[A_NS_WITHHELD] = 1 << 2;
  model[A_NS_WITHHELD_COUNT0+8]++;
  model_irq(1 << IRQ_NS_WITHHELD);
  check_read(A_NS_WITHHELD, 1 << 2, "withheld record racing the clear of its bit");

  // the counter clear of the withheld counts, with a count in the clearing cycle
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_COUNT_CLEAR;
  pwdata = 'h20;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  ns_stat_valid = 1;
  ns_stat_zone = 2'd1;
  evt[IRQ_NS_WITHHELD] = 1;
  @(negedge clk);
  psel = 0;
  penable = 0;
  ns_stat_valid = 0;
  evt = '0;
  release_time = $time;
  model[A_NS_SNR] = {6'd0, 1'b1, 1'b1, 2'd0, 2'd1, 1'b0, ns_stat_seq, ns_stat_snr};
  model_report_values();
  model[A_NS_WITHHELD] = model[A_NS_WITHHELD] | (1 << 1);
  for (int z = 0; z < 4; z++) model[A_NS_WITHHELD_COUNT0+4*z] = (z == 1) ? 1 : 0;
  model_irq(1 << IRQ_NS_WITHHELD);
  settle_and_check("withheld counts cleared in the cycle of a withheld record");
  $display("test noise status: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// counters and their clear
// one noise record of a zone, applied
task automatic noise_record(int zone, int seq);
  start_sector(zone, seq);
  result(seq, 0);
  send_record(3, seq, random_record());
  idle(2);
endtask

// a staging write of a noise register whose access phase is the cycle of a sector start
task automatic noise_write_racing_start(int zone, int offset, int seq);
  logic [31:0] value = $urandom;
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = 12'(staging(zone, offset));
  pwdata = value;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  drive_start(zone, seq);
  @(negedge clk);
  psel = 0;
  penable = 0;
  sos_pulse = 0;
  release_time = $time;
  model_write(staging(zone, offset), value, 4'hf);
endtask

// record count, gear and epoch of the noise statistics through restarts
task automatic test_noise_gear();
  int errors_at_start = errors;
  int zone = 2;
  int seq = 0;
  model_and_write(A_CTRL, 'h8);

  // a copy without a noise write keeps the count, one with it restarts
  model_and_write(staging(zone, O_NS_GEAR), 'h00030705);
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  start_sector(zone, seq++);
  settle_and_check("gear fields copied");
  for (int i = 0; i < 4; i++) begin
    noise_record(zone, seq % 8);
    seq++;
    settle_and_check($sformatf("after noise record %0d", i));
  end
  model_and_write(staging(zone, O_TAP0), 'h11);
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  start_sector(zone, (seq++) % 8);
  settle_and_check("copy without a noise write");
  model_and_write(staging(zone, O_NP_VAR0 + 4), 'h01020304, 4'h0);
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  start_sector((zone + 1) % 4, (seq++) % 8);
  settle_and_check("noise write pending over another zone's start");
  start_sector(zone, (seq++) % 8);
  settle_and_check("restart by a copy after a noise write without strobes");

  // records of other units and of other zones do not count
  start_sector(zone, seq % 8);
  result(seq % 8, 0);
  send_record(2, seq % 8, random_record());
  seq++;
  noise_record(1, seq % 8);
  seq++;
  settle_and_check("records of another unit and zone");

  // a failed sector's record is not counted
  start_sector(zone, seq % 8);
  result(seq % 8, 2);
  send_record(3, seq % 8, random_record());
  seq++;
  settle_and_check("noise record of an aborted sector");

  // a noise write in the copy cycle is not part of the copy and restarts at the next one
  noise_record(zone, seq % 8);
  seq++;
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  noise_write_racing_start(zone, O_NP_PRED0 + 12, seq % 8);
  seq++;
  settle_and_check("noise write racing a copy without a pending flag");
  noise_record(zone, seq % 8);
  seq++;
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  start_sector(zone, (seq++) % 8);
  settle_and_check("restart by the write that raced the earlier copy");

  // a noise write racing a copy with the flag already set restarts and stays set
  model_and_write(staging(zone, O_NP_PRED0), 'h5);
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  noise_write_racing_start(zone, O_NP_VAR0, seq % 8);
  seq++;
  settle_and_check("noise write racing a restart");
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  start_sector(zone, (seq++) % 8);
  settle_and_check("second restart from the racing write");

  // a noise write in the deciding cycle of a noise record of the same zone
  start_sector(zone, seq % 8);
  send_record(3, seq % 8, random_record());
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = 12'(staging(zone, O_NP_PRED0 + 4));
  pwdata = 'h00300030;
  pstrb = 4'hf;
  drive_result(seq % 8, 0);
  @(negedge clk);
  penable = 1;
  res_valid = 0;
  #4;
  checks++;
  if (!dut.u_zones.apply[3]) fail("noise record not decided in the access phase of the write");
  @(negedge clk);
  psel = 0;
  penable = 0;
  release_time = $time;
  model_write(staging(zone, O_NP_PRED0 + 4), 'h00300030, 4'hf);
  seq++;
  settle_and_check("noise write in the deciding cycle of a noise record");
  model_and_write(A_ZONE_UPDATE, 1 << zone);
  start_sector(zone, (seq++) % 8);
  settle_and_check("restart after the write that met a record");

  // the epoch wraps after eight restarts, and the count holds at 255
  for (int i = 0; i < 8; i++) begin
    model_and_write(staging(zone, O_NP_PRED0 + 4 * (i % 8)), $urandom);
    model_and_write(A_ZONE_UPDATE, 1 << zone);
    start_sector(zone, (seq++) % 8);
  end
  settle_and_check("eight restarts");
  for (int i = 0; i < 257; i++) begin
    noise_record(zone, seq % 8);
    seq++;
  end
  settle_and_check("record count held at 255");
  $display("test noise gear: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// latest first-read frequency fit of the timing unit
task automatic test_last_fit();
  int errors_at_start = errors;
  for (int i = 0; i < 4; i++) begin
    logic [15:0] value = 16'($urandom);
    begin_cycle();
    st_fit_valid = 1;
    st_fit_freq = value;
    model[A_TR_LAST_FIT] = {1'b1, 15'd0, value};
    end_cycle();
    st_fit_valid = 0;
    st_fit_freq = 16'($urandom);
    idle(2);
    check_read(A_TR_LAST_FIT, model[A_TR_LAST_FIT], "last fit");
  end
  $display("test last_fit: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

task automatic test_counters();
  int errors_at_start = errors;
  model_and_write(A_COUNT_CLEAR, 'h1f);
  model[A_SECTOR_COUNT] = 0;
  model[A_SYNC_MISS_COUNT] = 0;
  model[A_ABORT_COUNT] = 0;
  model[A_LLR_OVERFLOW_COUNT] = 0;
  model[A_AL_OVERFLOW_COUNT] = 0;
  for (int i = 0; i < 40; i++) begin
    int seq = i % 8;
    start_sector(i % 4, seq);
    result(seq, $urandom % 4);
    begin_cycle();
    evt[IRQ_LLR_OVERFLOW] = $urandom;
    evt[IRQ_AL_OVERFLOW]  = $urandom;
    if (evt[IRQ_LLR_OVERFLOW]) model[A_LLR_OVERFLOW_COUNT]++;
    if (evt[IRQ_AL_OVERFLOW]) model[A_AL_OVERFLOW_COUNT]++;
    model_irq(
        (evt[IRQ_LLR_OVERFLOW] << IRQ_LLR_OVERFLOW) | (evt[IRQ_AL_OVERFLOW] << IRQ_AL_OVERFLOW));
    end_cycle();
  end
  settle_and_check("counters after 40 sectors");

  // a clear in the same cycle as a count keeps that count
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_COUNT_CLEAR;
  pwdata = 'h1f;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  drive_start(1, 0);
  drive_result(3, 1);
  @(negedge clk);
  psel = 0;
  penable = 0;
  sos_pulse = 0;
  res_valid = 0;
  release_time = $time;
  model[A_SECTOR_COUNT] = 1;
  model[A_SYNC_MISS_COUNT] = 1;
  model[A_ABORT_COUNT] = 0;
  model[A_LLR_OVERFLOW_COUNT] = 0;
  model[A_AL_OVERFLOW_COUNT] = 0;
  settle_and_check("counters cleared in the cycle of a count");
  $display("test counters: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// random sector traffic: starts, in-order results and records of every unit,
// alone or in one cycle, with staging updates between them
task automatic test_random();
  int errors_at_start = errors;
  int applied_before = applied_count;
  int discarded_before = discarded_count;
  int next_seq = 0;
  int oldest = 0;
  int in_flight = 0;
  model_and_write(A_CTRL, 'hf);
  for (int step = 0; step < 600; step++) begin
    bit start_on = (in_flight < 8) && ($urandom % 3 == 0);
    bit result_on = (in_flight > 0) && ($urandom % 3 == 0);
    int zone = $urandom % 4;
    int code = ($urandom % 4 == 0) ? $urandom % 4 : 0;
    int unit = ($urandom % 2) ? $urandom % 4 : -1;
    int record_seq = (oldest + ($urandom % 3)) % 8;
    record_t r = random_record();
    if (step % 40 == 0) model_and_write(A_CTRL, ($urandom % 4 == 0) ? $urandom : 'hf);
    if ($urandom % 12 == 0) begin
      model_and_write(staging(zone, O_TAP0 + 4 * ($urandom % 16)), $urandom);
      model_and_write(staging(zone, O_VGA_INIT), $urandom);
      model_and_write(A_ZONE_UPDATE, 1 << zone);
    end
    begin_cycle();
    drive_step(start_on, zone, next_seq, result_on, oldest, code, unit, record_seq, r);
    end_cycle();
    if (start_on) begin
      next_seq = (next_seq + 1) % 8;
      in_flight++;
    end
    if (result_on) begin
      oldest = (oldest + 1) % 8;
      in_flight--;
    end
    if ($urandom % 4 == 0) idle($urandom % 4);
    if (step % 100 == 99) settle_and_check($sformatf("random traffic, step %0d", step + 1));
  end
  $display("check: random traffic applied %0d and discarded %0d records",
           applied_count - applied_before, discarded_count - discarded_before);
  checks++;
  if (applied_count - applied_before < 20 || discarded_count - discarded_before < 20)
    fail("random traffic applied or discarded too few records");
  $display("test random: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

// reset in the middle of an access and with updates pending
task automatic test_reset_mid_access();
  int errors_at_start = errors;
  logic [31:0] data;
  model_and_write(A_ZONE_UPDATE, 'hf);
  model_and_write(A_SCRATCH, 'h1234_5678);

  // an interrupt pending when the reset comes
  model_and_write(A_IRQ_RAW, 'h1ffff);
  model_and_write(A_IRQ_MASK, 1 << IRQ_ADC_GAP);
  begin_cycle();
  evt[IRQ_ADC_GAP] = 1;
  #4;
  checks++;
  if (irq !== 1'b0) fail("irq high before the edge that takes the event");
  end_cycle();
  #4;
  checks++;
  if (irq !== 1'b1) fail("irq low in the cycle after an unmasked event");

  // an access phase in the first reset cycle completes at the edge that resets the block
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = 1;
  paddr = A_SCRATCH;
  pwdata = 'h0bad_cafe;
  pstrb = 4'hf;
  @(negedge clk);
  penable = 1;
  rst_n   = 0;
  #4;
  checks++;
  if (pready !== 1'b1) fail("access phase in the first reset cycle did not complete");
  checks++;
  if (irq !== 1'b1) fail("irq fell before the first edge of the reset");
  @(negedge clk);
  psel = 0;
  penable = 0;
  for (int i = 0; i < 3; i++) begin
    #4;
    checks++;
    if (pready !== 1'b0) fail("pready high during reset");
    checks++;
    if (irq !== 1'b0) fail("irq high during reset");
    @(negedge clk);
  end

  // a setup phase in reset, held by the master through the release
  psel = 1;
  penable = 0;
  pwdata = 'hcafe_f00d;
  @(negedge clk);
  penable = 1;
  #4;
  checks++;
  if (pready !== 1'b0) fail("pready high during reset");
  @(negedge clk);
  rst_n = 1;
  #4;
  checks++;
  if (pready !== 1'b0) fail("pready in the first cycle after reset of an access begun in reset");
  @(negedge clk);
  #4;
  checks++;
  if (pready !== 1'b1) fail("access held through reset did not complete with one wait state");
  @(negedge clk);
  psel = 0;
  penable = 0;
  release_time = $time;
  model_reset();
  foreach (seq_started[s]) begin
    seq_started[s] = 0;
    seq_done[s] = 0;
  end
  foreach (held_valid[u]) held_valid[u] = 0;
  model[A_SCRATCH] = 'hcafe_f00d;
  check_all("after a reset in mid-access");
  check_zone_outputs("after a reset in mid-access");
  read(A_SCRATCH, data);
  checks++;
  if (last_waits != 0) fail("access after reset was not zero-wait");
  $display("test reset_mid_access: %0s", (errors == errors_at_start) ? "ok" : "FAILED");
endtask

initial begin
  reg_count = regs_count();
  for (int i = 0; i < reg_count; i++) begin
    int address, access, reset_value, mask;
    regs_entry(i, address, access, reset_value, mask);
    reg_address.push_back(address);
    reg_access.push_back(access);
    reg_reset.push_back(reset_value);
    reg_mask.push_back(mask);
    reg_names.push_back(regs_name(i));
  end
  $display("register table: %0d registers from the header", reg_count);
  checks++;
  if (reg_count < 100) fail("register table too short");

  test_reset_values();
  test_undefined();
  test_access();
  test_update();
  test_collisions();
  test_visibility();
  test_discard();
  test_in_flight();
  test_overrun();
  test_noise_seq_reuse();
  test_interrupts();
  test_counters();
  test_noise_status();
  test_noise_gear();
  test_last_fit();
  test_random();
  test_reset_mid_access();

  if (errors == 0 && checks > 1000) $display("PASS tb_regs: %0d checks", checks);
  else $display("FAIL tb_regs: %0d errors in %0d checks", errors, checks);
  $finish;
end

initial begin
  #50ms;
  $display("FAIL tb_regs: timeout");
  $finish;
end

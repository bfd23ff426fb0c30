// ============================================================================
// tb_tests.svh : directed tests of the top-level testbench
// ============================================================================

// ============================================================================
// Test: underrun
// ============================================================================

// Stall the tail of one frame on some streams beyond the slack. Frames
// before it are checked against the model, the strobe must be withheld,
// and every later frame must be one ramp step toward the safe codes.
task automatic test_underrun();
  bit          completed;
  logic [31:0] data;
  logic [31:0] mask;

  u_sb.underrun_test  = 1'b1;
  u_sb.underrun_frame = -1;
  case_running        = 1'b1;
  fork
    run_case(completed);
    begin
      while (!u_sb.strobes_started && case_running) begin
        @(posedge clk);
      end
      if (u_sb.strobes_started) begin
        longint frame;
        // Stall a frame in which a lane moves, when the case has one
        if (u_sb.first_model_frame > u_sb.first_strobe_frame) begin
          frame = u_sb.first_model_frame + 2 + longint'(rnd(16));
        end else begin
          frame = u_sb.first_strobe_frame + 4 + longint'(rnd(12));
        end
        if (16 * (frame + 12) + STROBE_TICK > longint'(run_ticks)) begin
          fail($sformatf("case too short to stall frame %0d and watch the ramp", frame));
        end
        if (!$value$plusargs("underrun_streams=%h", mask)) begin
          mask = 32'(1 + rnd((1 << N_STREAMS) - 1));
        end
        overrun_streams      = N_STREAMS'(mask);
        overrun_frame        = frame;
        u_sb.underrun_frame  = frame;
        u_sb.underrun_stream = 0;
        while (!overrun_streams[u_sb.underrun_stream]) begin
          u_sb.underrun_stream++;
        end
        $display("underrun: frame %0d stalled on streams %03h", frame, overrun_streams);
      end
    end
  join
  check(completed, "underrun run did not complete");

  begin
    longint unsigned limit;
    limit = cycles + 2 * POLL_LIMIT;
    do begin
      reg_read(REG_STATUS, data);
    end while (!data[3] && cycles < limit);
    check(data[3], "STATUS.ABORT_DONE not set after the ramp");
  end
  reg_expect(REG_IRQ_STATUS, 32'h20, 32'h20, "IRQ_STATUS.ABORT_DONE after the ramp");
  reg_write(REG_CTRL, 32'h8);
  repeat (4) @(posedge clk);
  reg_expect(REG_STATUS, 32'h4, 32'h0, "STATUS.ABORT after ABORT_CLEAR");
  for (int l = 0; l < N_LANES; l++) begin
    reg_expect(REG_LANE_STATE + REG_ADDR_W'(4 * l), 32'hf, 32'(LANE_IDLE), $sformatf(
               "LANE_STATE %0d after ABORT_CLEAR", l));
  end
endtask

// ============================================================================
// Test: reset in mid-traffic
// ============================================================================

// Reset once while the DMA has bursts outstanding and once while frames
// stream, then run the whole case again and check it. The length of every
// reset in edges comes from +reset_cycles, and a comma list of frame phases
// in +reset_phase is taken in turn by the resets. +reset_idle=1 adds a
// reset before the first run, with nothing in flight.
int unsigned mid_reset_cycles;
int          mid_reset_phases[$];
int unsigned mid_reset_count;

function automatic void read_reset_phases(input string text);
  int value;
  bit digits;

  value  = 0;
  digits = 1'b0;
  for (int i = 0; i <= text.len(); i++) begin
    if (i < text.len() && text[i] >= "0" && text[i] <= "9") begin
      value  = 10 * value + int'(text[i] - "0");
      digits = 1'b1;
    end else if (i == text.len() || text[i] == ",") begin
      check(digits && value < 16,
            $sformatf("+reset_phase=%s is not a list of phases 0 to 15", text));
      mid_reset_phases.push_back(value);
      value  = 0;
      digits = 1'b0;
    end else begin
      fail($sformatf("+reset_phase=%s is not a list of phases 0 to 15", text));
      return;
    end
  end
endfunction

function automatic int unsigned mid_reset_length();
  return (mid_reset_cycles != 0) ? mid_reset_cycles : 4 + rnd(8);
endfunction

function automatic int mid_reset_phase();
  int phase;
  if (mid_reset_phases.size() == 0) begin
    return -1;
  end
  phase = mid_reset_phases[mid_reset_count % mid_reset_phases.size()];
  mid_reset_count++;
  return phase;
endfunction

// True when the next edge but one samples the frame phase of the next reset
function automatic bit two_before_phase();
  if (mid_reset_phases.size() == 0) begin
    return 1'b1;
  end
  return tick[3:0] == 4'(mid_reset_phases[mid_reset_count % mid_reset_phases.size()] - 2);
endfunction

task automatic test_reset_mid();
  bit              completed;
  longint unsigned limit;
  longint          hold_frames;
  string           text;
  int unsigned     idle;

  if (!$value$plusargs("reset_cycles=%d", mid_reset_cycles)) begin
    mid_reset_cycles = 0;
  end
  mid_reset_phases.delete();
  mid_reset_count = 0;
  if ($value$plusargs("reset_phase=%s", text)) begin
    read_reset_phases(text);
  end
  if (!$value$plusargs("reset_idle=%d", idle)) begin
    idle = 0;
  end

  if (idle != 0) begin
    $display("reset while idle at tick %0d", tick);
    apply_reset(mid_reset_length(), mid_reset_phase());
  end

  case_running = 1'b1;
  fork
    run_case(completed);
  join_none
  limit = cycles + POLL_LIMIT;
  while (case_running && !(u_host.outstanding > 0 && two_before_phase()) && cycles < limit) begin
    @(posedge clk);
  end
  check(u_host.outstanding > 0, "no DMA burst in flight to reset into");
  $display("reset during DMA at tick %0d, %0d bursts outstanding", tick, u_host.outstanding);
  apply_reset(mid_reset_length(), mid_reset_phase());
  u_cover.hit(u_cover.HIT_RESET_MID_TRAFFIC);
  while (case_running) begin
    @(posedge clk);
  end

  case_running = 1'b1;
  fork
    run_case(completed);
  join_none
  // Reset while a lane moves, when the case has one
  hold_frames = 2 + longint'(rnd(20));
  while (case_running && !u_sb.strobes_started) begin
    @(posedge clk);
  end
  if (u_sb.first_model_frame > u_sb.first_strobe_frame) begin
    hold_frames += u_sb.first_model_frame - u_sb.first_strobe_frame;
  end
  while (case_running && longint'(tick) < 16 * (u_sb.first_strobe_frame + hold_frames)) begin
    @(posedge clk);
  end
  check(case_running && u_sb.strobes_started, "no frames streaming to reset into");
  $display("reset while streaming at tick %0d", tick);
  apply_reset(mid_reset_length(), mid_reset_phase());
  u_cover.hit(u_cover.HIT_RESET_MID_TRAFFIC);
  while (case_running) begin
    @(posedge clk);
  end

  run_case(completed);
  check(completed, "run after the resets did not complete");
endtask

// ============================================================================
// Test: registers
// ============================================================================

typedef struct {
  logic [REG_ADDR_W-1:0] addr;
  logic [31:0]           mask;
  logic [31:0]           reset_value;
} reg_desc_t;

reg_desc_t rw_regs[$];

function automatic void add_rw(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] mask,
                               input logic [31:0] reset_value = 32'h0);
  reg_desc_t desc;
  desc.addr        = addr;
  desc.mask        = mask;
  desc.reset_value = reset_value;
  rw_regs.push_back(desc);
endfunction

function automatic void add_zone(input int ch);
  logic [REG_ADDR_W-1:0] base;
  base = REG_ZONE_BASE + REG_ADDR_W'(64 * ch);
  add_rw(base + 16'h00, 32'h7);
  add_rw(base + 16'h04, 32'hffff_ffff);
  add_rw(base + 16'h08, 32'hffff_ffff);
  add_rw(base + 16'h0c, 32'hffff_ffff);
  add_rw(base + 16'h10, 32'hffff_ffff);
  add_rw(base + 16'h14, 32'hffff_ffff);
  add_rw(base + 16'h18, 32'hffff_ffff);
  add_rw(base + 16'h1c, 32'hffff);
  add_rw(base + 16'h20, 32'hffff);
  add_rw(base + 16'h24, 32'hff_ffff);
  add_rw(base + 16'h28, 32'hff_ffff);
  add_rw(base + 16'h2c, 32'hff);
endfunction

function automatic void add_ttl(input int ch);
  add_rw(REG_TTL_BASE + REG_ADDR_W'(8 * ch), 32'hffff);
  add_rw(REG_TTL_BASE + REG_ADDR_W'(8 * ch) + 16'h4, 32'h1);
endfunction

function automatic void build_rw_list();
  rw_regs.delete();
  add_rw(REG_IRQ_ENABLE, 32'h7f);
  add_rw(REG_SEQ_START, 32'h3fff);
  add_rw(REG_TICK_LOAD_LO, 32'hffff_ffff);
  add_rw(REG_TICK_LOAD_HI, 32'hffff_ffff);
  add_rw(REG_DMA_ADDR_LO, 32'hffff_ffe0);
  add_rw(REG_DMA_ADDR_HI, 32'hffff_ffff);
  add_rw(REG_DMA_LENGTH, 32'h3fff);
  add_rw(REG_DMA_DEST, 32'h1fff_0017);
  add_rw(REG_ABORT_ENABLE, 32'hffff_ffff);
  add_rw(REG_RESULT_WMARK, 32'hff, 32'h1);
  add_rw(REG_ACQ_TIMEOUT, 32'hffff);
  add_rw(REG_LATE_START_ENABLE, 32'(header("BCY_LATE_START_ENABLE_FAULT_MASK")));
  add_zone(0);
  add_zone(1 + int'(rnd(30)));
  add_zone(31);
  add_ttl(0);
  add_ttl(1 + int'(rnd(62)));
  add_ttl(63);
endfunction

// The header's ID value must be made of its own fields, and the register
// must read that value field by field
task automatic check_id();
  logic [31:0] id;
  logic [31:0] composed;
  composed = (32'(header("BCY_ID_BLOCK")) << header("BCY_ID_BLOCK_SHIFT")) |
      (32'(header("BCY_ID_MAJOR")) << header("BCY_ID_MAJOR_SHIFT")) |
      (32'(header("BCY_ID_MINOR")) << header("BCY_ID_MINOR_SHIFT"));
  check(composed == ID_VALUE, $sformatf(
        "header ID value %s, its fields make %s", hex32(ID_VALUE), hex32(composed)));
  reg_read(REG_ID, id);
  check(id == ID_VALUE, $sformatf("ID reads %s, header %s", hex32(id), hex32(ID_VALUE)));
  check(field(id, "BCY_ID_BLOCK") == 32'(header("BCY_ID_BLOCK")), $sformatf(
        "ID block code %s", hex32(field(id, "BCY_ID_BLOCK"))));
  check(field(id, "BCY_ID_MAJOR") == 32'(header("BCY_ID_MAJOR")) &&
          field(id, "BCY_ID_MINOR") == 32'(header("BCY_ID_MINOR")), $sformatf(
        "ID version %0d.%0d, header %0d.%0d", field(id, "BCY_ID_MAJOR"),
        field(id, "BCY_ID_MINOR"), header("BCY_ID_MAJOR"), header("BCY_ID_MINOR")));
endtask

task automatic check_reset_values();
  check_id();
  reg_expect(REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL reads zero");
  reg_expect(REG_STATUS, 32'hff, STATUS_RESET, "STATUS");
  reg_expect(REG_IRQ_STATUS, 32'h7f, 32'h0, "IRQ_STATUS");
  reg_expect(REG_SEQ_PC, 32'h3fff, 32'h0, "SEQ_PC");
  reg_expect(REG_TICK_HI, 32'hffff_ffff, 32'h0, "TICK_HI");
  reg_expect(REG_DMA_PUSH, 32'hffff_ffff, 32'h0, "DMA_PUSH reads zero");
  reg_expect(REG_DMA_STATUS, 32'h00ff_ff37, 32'h0, "DMA_STATUS");
  reg_expect(REG_FAULT_POP, 32'h8000_0000, 32'h0, "FAULT_POP empty");
  reg_expect(REG_FAULT_INFO, 32'h00ff_ffff, 32'h0, "FAULT_INFO");
  reg_expect(REG_RESULT_POP, 32'h8000_0000, 32'h0, "RESULT_POP empty");
  reg_expect(REG_RESULT_INFO, 32'h00ff_00ff, 32'h0, "RESULT_INFO");
  reg_expect(REG_CLAMP_COUNT, 32'hffff, 32'h0, "CLAMP_COUNT");
  reg_expect(REG_LATE_COUNT, 32'hffff_ffff, 32'h0, "LATE_COUNT");
  reg_expect(REG_LATE_START, 32'hffff_ffff, 32'(header("BCY_LATE_START_RESET")), "LATE_START");
  for (int l = 0; l < N_LANES; l++) begin
    reg_expect(REG_LANE_STATE + REG_ADDR_W'(4 * l), 32'hf, 32'h0, $sformatf("LANE_STATE %0d", l));
  end
  for (int i = 0; i < 6; i++) begin
    reg_expect(REG_CLAMP_STICKY + REG_ADDR_W'(4 * i), 32'hffff_ffff, 32'h0, $sformatf(
               "CLAMP_STICKY %0d", i));
  end
  for (int ch = 0; ch < N_DET; ch++) begin
    reg_expect(zone_count_addr(ch), 32'hffff_ffff, 32'h0, $sformatf("ZONE_COUNT %0d", ch));
  end
  foreach (rw_regs[i]) begin
    reg_expect(rw_regs[i].addr, rw_regs[i].mask, rw_regs[i].reset_value, "reset value");
  end
endtask

// ZONE_COUNT keeps its count through writes. The specification gives no
// response for a write to a read-only register, so only its completion is
// checked.
task automatic check_zone_count_read_only();
  logic [1:0] resp;
  bit         done;
  for (int ch = 0; ch < N_DET; ch++) begin
    u_axil.write(zone_count_addr(ch), rnd32() | 32'h1, resp, done);
    check(done, $sformatf("write to ZONE_COUNT %0d not answered", ch));
  end
  for (int ch = 0; ch < N_DET; ch++) begin
    reg_expect(zone_count_addr(ch), 32'hffff_ffff, 32'h0, $sformatf(
               "ZONE_COUNT %0d after a write", ch));
  end
endtask

// A read in the cycle of a write to the same register returns the old
// value; a read after the write response returns the new one
task automatic check_same_cycle();
  for (int i = 0; i < 24; i++) begin
    logic            [31:0] old_value;
    logic            [31:0] new_value;
    logic            [31:0] data;
    logic            [ 1:0] wresp;
    logic            [ 1:0] rresp;
    bit                     wdone;
    bit                     rdone;
    int unsigned            delay;
    longint unsigned        write_cycle;
    old_value = 32'(rnd(16384));
    new_value = old_value ^ 32'h2aaa;
    delay = rnd(3);
    reg_write(REG_SEQ_START, old_value);
    fork
      u_axil.write(REG_SEQ_START, new_value, wresp, wdone, 1'b1);
      begin
        repeat (delay) @(posedge clk);
        u_axil.read(REG_SEQ_START, data, rresp, rdone, 1'b1);
      end
    join
    check(wdone && rdone && wresp == RESP_OKAY && rresp == RESP_OKAY,
          "same-register write and read not both answered OKAY");
    write_cycle = (u_axil.aw_cycle > u_axil.w_cycle) ? u_axil.aw_cycle : u_axil.w_cycle;
    if (u_axil.ar_cycle == write_cycle) begin
      u_cover.hit(u_cover.HIT_SAME_CYCLE_READ_WRITE);
      check(data[13:0] == old_value[13:0], $sformatf(
            "read in the cycle of the write returns %s, old value %s", hex32(data), hex32(old_value)
            ));
    end else if (u_axil.ar_cycle > u_axil.b_cycle) begin
      check(data[13:0] == new_value[13:0], $sformatf(
            "read after the write response returns %s, new value %s", hex32(data), hex32(new_value)
            ));
    end
    reg_expect(REG_SEQ_START, 32'h3fff, new_value, "SEQ_START after the same-cycle write");
  end
endtask

// Four descriptors fit, the next push is refused, and all complete with
// DMA_DONE raised
task automatic check_dma_queue();
  int unsigned            accepted;
  bit                     refused;
  longint unsigned        base;
  longint unsigned        limit;
  logic            [31:0] data;
  logic            [ 1:0] resp;
  bit                     done;

  base = 64'h0000_0004_0000_0000 + 64'(rnd(1024)) * 4096;
  u_host.restart();
  u_host.add_range(base, 1);
  reg_write(REG_DMA_ADDR_LO, base[31:0]);
  reg_write(REG_DMA_ADDR_HI, base[63:32]);
  reg_write(REG_DMA_LENGTH, 32'd1);
  reg_write(REG_DMA_DEST, 32'h0000_0000);
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h7f);
  u_host.ar_ready_pct = 0;
  accepted = 0;
  refused = 1'b0;
  for (int i = 0; i < 8 && !refused; i++) begin
    u_axil.write(REG_DMA_PUSH, 32'h0, resp, done);
    if (!done) begin
      break;
    end
    if (resp == RESP_OKAY) begin
      accepted++;
    end else begin
      refused = 1'b1;
      check(resp == RESP_SLVERR, $sformatf("push to a full queue answered %0d", resp));
    end
  end
  check(refused, "no push refused with 8 loads stalled");
  check(accepted == 4 || accepted == 5, $sformatf(
        "%0d pushes accepted before the queue refused one", accepted));
  reg_expect(REG_DMA_STATUS, 32'h17, 32'h14, "DMA_STATUS with a full queue");

  u_host.ar_ready_pct = 70;
  limit = cycles + POLL_LIMIT;
  do begin
    reg_read(REG_DMA_STATUS, data);
  end while ((data[4] || data[2:0] != 0) && cycles < limit);
  check(data[15:8] == 8'(accepted) && data[23:16] == 8'h0 && !data[5], $sformatf(
        "DMA_STATUS %s after %0d loads", hex32(data), accepted));
  check(u_host.beats == longint'(accepted), $sformatf(
        "%0d beats read for %0d one-word loads", u_host.beats, accepted));

  reg_expect(REG_IRQ_STATUS, 32'h8, 32'h8, "IRQ_STATUS.DMA_DONE");
  check(!irq, "o_irq high with every source disabled");
  reg_write(REG_IRQ_ENABLE, 32'h8);
  repeat (3) @(posedge clk);
  check(irq, "o_irq low with DMA_DONE set and enabled");
  reg_write(REG_IRQ_STATUS, 32'h8);
  repeat (3) @(posedge clk);
  reg_expect(REG_IRQ_STATUS, 32'h8, 32'h0, "IRQ_STATUS.DMA_DONE after write-one-to-clear");
  check(!irq, "o_irq high after its status bit was cleared");
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// Block tick minus the testbench's tick; only a load changes it
longint unsigned tick_offset = 0;

// TICK_LO is sampled inside its transfer, and the TICK_HI read after it
// returns the high word latched by that read
task automatic read_tick(output longint unsigned value, output longint unsigned first,
                         output longint unsigned last);
  logic [31:0] low;
  logic [31:0] high;
  first = longint'(tick) + 1;
  reg_read(REG_TICK_LO, low);
  last = longint'(tick);
  reg_read(REG_TICK_HI, high);
  value = {high, low};
endtask

task automatic expect_tick(input string what);
  longint unsigned value;
  longint unsigned first;
  longint unsigned last;
  read_tick(value, first, last);
  check(value - tick_offset >= first && value - tick_offset <= last, $sformatf(
        "%s: tick reads 0x%016h, expected 0x%016h to 0x%016h",
        what,
        value,
        first + tick_offset,
        last + tick_offset
        ));
endtask

task automatic tick_load_regs(input longint unsigned value);
  reg_write(REG_TICK_LOAD_LO, value[31:0]);
  reg_write(REG_TICK_LOAD_HI, value[63:32]);
  reg_expect(REG_TICK_LOAD_LO, 32'hffff_ffff, value[31:0], "TICK_LOAD_LO read back");
  reg_expect(REG_TICK_LOAD_HI, 32'hffff_ffff, value[63:32], "TICK_LOAD_HI read back");
endtask

// A load written in tick X takes effect in tick X + 7, and TICK_LO reads
// accepted from tick X + 6 on show it
localparam longint TICK_LOAD_CYCLE = 7;
localparam longint TICK_LOAD_READ = 6;

// Write CTRL early in a block of 32 ticks, so the load lands inside that
// block and bits 4:0 of the block tick stay those of the testbench's tick.
// Return once a TICK_LO read shows the load.
task automatic ctrl_tick_load(input logic [31:0] ctrl, input longint unsigned value,
                              input bit loads);
  longint unsigned       first;
  longint unsigned       performed;
  logic            [1:0] resp;
  bit                    done;
  while (tick[4:0] != 5'd2) begin
    @(posedge clk);
  end
  first = longint'(tick) + 1;
  u_axil.write(REG_CTRL, ctrl, resp, done, 1'b1);
  performed = write_performed_tick();
  check(done && resp == RESP_OKAY, $sformatf("CTRL write %s answered %0d", hex32(ctrl), resp));
  check((first >> 5) == ((performed + TICK_LOAD_CYCLE) >> 5), $sformatf(
        "CTRL write from tick %0d loads in tick %0d, in another 32-tick block", first,
        performed + TICK_LOAD_CYCLE));
  if (loads) begin
    tick_offset = (value & ~longint'(31)) - (first & ~longint'(31));
  end
  while (longint'(tick) < performed + TICK_LOAD_READ) begin
    @(posedge clk);
  end
endtask

task automatic wait_halted(input string what);
  longint unsigned limit;
  logic [31:0] data;
  limit = cycles + POLL_LIMIT;
  do begin
    reg_read(REG_STATUS, data);
  end while (data[1:0] != 2'b10 && cycles < limit);
  check(data[1:0] == 2'b10, $sformatf("%s: STATUS %s, not halted", what, hex32(data)));
endtask

// CTRL.TICK_LOAD loads tick 63:5 only while the sequencer is halted, keeps
// bits 4:0 counting, and a write with RUN as well loads without running
task automatic check_tick_load();
  longint unsigned              value;
  longint unsigned              first;
  longint unsigned              last;
  longint unsigned              base;
  longint unsigned              limit;
  logic            [      31:0] data;
  logic            [WORD_W-1:0] word;

  expect_tick("tick before any load");

  value = {rnd32(), rnd32()};
  tick_load_regs(value);
  expect_tick("tick after TICK_LOAD_LO and _HI writes alone");
  ctrl_tick_load(32'h40, value, 1'b1);
  expect_tick("tick after a load while halted");
  repeat (40 + rnd(40)) @(posedge clk);
  expect_tick("tick counting on after a load");

  // 32 ticks below 2^32, with bits 4:0 that must not load
  value = 64'h0000_0000_ffff_ffe0 | 64'(rnd(32));
  tick_load_regs(value);
  ctrl_tick_load(32'h40, value, 1'b1);
  read_tick(value, first, last);
  check(value[63:32] == 32'h0 && value - tick_offset >= first && value - tick_offset <= last,
        $sformatf("tick 0x%016h read just after loading 0x00000000ffffffe0", value));
  repeat (40) @(posedge clk);
  reg_expect(REG_TICK_HI, 32'hffff_ffff, 32'h0, "TICK_HI latched before the carry");
  read_tick(value, first, last);
  check(value[63:32] == 32'h1, $sformatf(
        "TICK_HI %s 40 ticks after loading 0x00000000ffffffe0, expected 1", hex32(value[63:32])));
  expect_tick("tick after the carry into TICK_HI");

  // RUN in the same write is ignored
  value = {rnd32(), rnd32()};
  tick_load_regs(value);
  ctrl_tick_load(32'h41, value, 1'b1);
  expect_tick("tick after a load with RUN");
  reg_expect(REG_STATUS, 32'h3, 32'h2, "STATUS after CTRL.TICK_LOAD with RUN");

  // A program that waits for a trigger that never comes
  base = 64'h0000_0005_0000_0000 + 64'(rnd(1024)) * 4096;
  word = '0;
  word[INSTR_W-1-:8] = OP_WAIT_TRIG;
  word[WORD_W-1-:8] = OP_HALT;
  u_host.add_range(base, 1);
  u_host.put_word(base, word);
  reg_write(REG_SEQ_START, 32'h0);
  dma_load(base, 1, TBL_IMEM, 1'b0);
  dma_idle(data);
  check(data[23:16] == 8'd0, $sformatf("DMA_STATUS %s after the program load", hex32(data)));
  reg_write(REG_CTRL, 32'h1);
  limit = cycles + POLL_LIMIT;
  do begin
    reg_read(REG_STATUS, data);
  end while (data[1:0] != 2'b01 && cycles < limit);
  check(data[1:0] == 2'b01, $sformatf("STATUS %s after CTRL.RUN, not running", hex32(data)));

  // Ignored while running, though both registers take their values
  value = {rnd32(), rnd32()};
  tick_load_regs(value);
  ctrl_tick_load(32'h40, value, 1'b0);
  expect_tick("tick after CTRL.TICK_LOAD while running");
  repeat (40 + rnd(40)) @(posedge clk);
  expect_tick("tick counting on after a load while running");
  reg_expect(REG_SEQ_PC, 32'h3fff, 32'h0, "SEQ_PC on the WAIT_TRIG");

  // Halted again, the stored value loads
  reg_write(REG_CTRL, 32'h2);
  wait_halted("CTRL.HALT during a WAIT_TRIG");
  reg_expect(REG_SEQ_PC, 32'h3fff, 32'h0, "SEQ_PC on the abandoned WAIT_TRIG");
  expect_tick("tick after the halt");
  ctrl_tick_load(32'h40, value, 1'b1);
  expect_tick("tick after a load once halted again");
endtask

task automatic test_regs();
  logic [          31:0] data;
  logic [          31:0] values  [$];
  logic [REG_ADDR_W-1:0] unmapped[$];

  build_rw_list();
  check_reset_values();

  // Read back, in order and then shuffled
  foreach (rw_regs[i]) begin
    values.push_back(rnd32());
    reg_write(rw_regs[i].addr, values[i]);
  end
  foreach (rw_regs[i]) begin
    reg_expect(rw_regs[i].addr, rw_regs[i].mask, values[i], "read back");
  end
  foreach (rw_regs[i]) begin
    int j;
    j = int'(rnd(rw_regs.size()));
    reg_expect(rw_regs[j].addr, rw_regs[j].mask, values[j], "read back, shuffled");
  end

  // Unmapped addresses answer SLVERR and change nothing
  unmapped = '{
      16'h002c,
      16'h0048,
      16'h004c,
      16'h007c,
      16'h00a0,
      16'h00bc,
      16'h00d8,
      16'h00fc,
      16'h0114,
      16'h0800,
      16'h0ffc,
      16'h1034,
      16'h107c,
      16'h17fc,
      16'h1800,
      16'h1ffc,
      16'h2200,
      16'h2ffc,
      16'h3000,
      16'h8000,
      16'hfffc
  };
  unmapped.push_back(REG_ZONE_BASE + REG_ADDR_W'(64 * rnd(32) + 52 + 4 * rnd(3)));
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], data, RESP_SLVERR);
    check(data == 32'h0, $sformatf("unmapped 0x%04h reads %s", unmapped[i], hex32(data)));
    reg_write(unmapped[i], rnd32(), RESP_SLVERR);
  end
  foreach (rw_regs[i]) begin
    reg_expect(rw_regs[i].addr, rw_regs[i].mask, values[i], "after unmapped writes");
  end

  check_zone_count_read_only();
  reg_write(REG_LATE_START, rnd32() | 32'h1);
  reg_expect(REG_LATE_START, 32'hffff_ffff, 32'h0, "LATE_START after a write");
  check_same_cycle();

  // Tick counter
  begin
    longint unsigned first;
    first = longint'(tick) + 1;
    reg_read(REG_TICK_LO, data);
    check(longint'(data) >= first && longint'(data) <= longint'(tick), $sformatf(
          "TICK_LO %0d outside the transfer, ticks %0d to %0d", data, first, tick));
    reg_expect(REG_TICK_HI, 32'hffff_ffff, 32'h0, "TICK_HI");
  end

  check_dma_queue();
  check_tick_load();
endtask

// ============================================================================
// Test: DMA errors
// ============================================================================

task automatic dma_load(input longint unsigned base, input int unsigned words,
                        input table_e table_id, input bit bank);
  reg_write(REG_DMA_ADDR_LO, base[31:0]);
  reg_write(REG_DMA_ADDR_HI, base[63:32]);
  reg_write(REG_DMA_LENGTH, 32'(words));
  reg_write(REG_DMA_DEST, {27'h0, bank, 1'b0, table_id});
  reg_write(REG_DMA_PUSH, 32'h0);
endtask

task automatic dma_idle(output logic [31:0] status);
  longint unsigned limit;
  limit = cycles + POLL_LIMIT;
  do begin
    reg_read(REG_DMA_STATUS, status);
  end while ((status[4] || status[2:0] != 0) && cycles < limit);
  check(!status[4], "DMA still busy");
endtask

task automatic expect_fault(input fault_e code, input int index, input string what);
  logic [31:0] data;
  reg_read(REG_FAULT_POP, data);
  u_cover.sample_fault(int'(data[28:24]));
  check(data[31] && data[28:24] == code && int'(data[23:16]) == index, $sformatf(
        "%s: FAULT_POP %s, expected code %0d index %0d", what, hex32(data), code, index));
endtask

task automatic expect_no_fault(input string what);
  reg_expect(REG_FAULT_POP, 32'h8000_0000, 32'h0, what);
endtask

task automatic test_dma_error();
  int unsigned            page;
  int unsigned            back;
  longint unsigned        base;
  int unsigned            words;
  int unsigned            error_beat;
  logic            [31:0] status;
  logic            [31:0] data;
  table_e                 table_id;
  longint unsigned        beats_before;

  // A load that crosses a 4 KB page, into the fill bank or the
  // instruction memory
  words = 24 + rnd(40);
  page  = 1 + rnd(512);
  back  = 32 * (1 + rnd(8));
  base  = 64'h0000_0002_0000_0000 + 64'(page) * 4096 - 64'(back);
  note($sformatf("dma: first word 0x%016h", base));
  table_id = table_e'(rnd(5));
  u_host.restart();
  u_host.add_range(base, words);
  error_beat      = rnd(words);
  u_host.err_beat = longint'(error_beat);
  if (!$value$plusargs("host_err_resp=%d", u_host.err_resp)) begin
    u_host.err_resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
  end
  $display("dma: %0d words from 0x%016h into table %0d, beat %0d answers %0d", words, base,
           table_id, error_beat, u_host.err_resp);

  // Error: the load fails and later loads are discarded
  dma_load(base, words, table_id, 1'b1);
  dma_idle(status);
  check(status[23:16] == 8'd1 && status[15:8] == 8'd0 && status[5], $sformatf(
        "DMA_STATUS %s after a failed load", hex32(status)));
  check(u_host.error_beats == 1, "the error beat was not sent");
  expect_fault(FLT_DMA_ERROR, int'(table_id), "failed load");
  expect_no_fault("one fault for a failed load");

  u_host.err_beat = -1;
  beats_before    = u_host.beats;
  dma_load(base, words, table_id, 1'b1);
  dma_idle(status);
  check(u_host.beats == beats_before, "a load after a failure read host memory");
  check(status[15:8] == 8'd0 && status[5], $sformatf(
        "DMA_STATUS %s after a discarded load", hex32(status)));

  // The swap after it is cancelled and the bank stays
  reg_write(REG_DMA_PUSH, 32'h1);
  dma_idle(status);
  expect_fault(FLT_SWAP_CANCELLED, 0, "swap after a failed load");
  check(!status[5], $sformatf("DMA_STATUS %s: DISCARD still set after the swap", hex32(status)));
  reg_expect(REG_STATUS, 32'h20, 32'h0, "STATUS.BANK after a cancelled swap");

  // The same load now completes
  beats_before = u_host.beats;
  dma_load(base, words, table_id, 1'b1);
  dma_idle(status);
  check(status[15:8] == 8'd1, $sformatf("DMA_STATUS %s after a good load", hex32(status)));
  check(u_host.beats == beats_before + longint'(words), $sformatf(
        "%0d beats read for %0d words", u_host.beats - beats_before, words));
  expect_no_fault("no fault for a good load");

  // A load into the playing bank is refused, and so is the next swap
  beats_before = u_host.beats;
  dma_load(base, 1, TBL_COEF, 1'b0);
  dma_idle(status);
  check(u_host.beats == beats_before, "a refused load read host memory");
  check(status[5], $sformatf("DMA_STATUS %s: DISCARD clear after a refused load", hex32(status)));
  expect_fault(FLT_DMA_REFUSED, int'(TBL_COEF), "load into the playing bank");
  reg_write(REG_DMA_PUSH, 32'h1);
  dma_idle(status);
  expect_fault(FLT_SWAP_CANCELLED, 0, "swap after a refused load");
  reg_expect(REG_STATUS, 32'h20, 32'h0, "STATUS.BANK after the second cancelled swap");
  reg_read(REG_DMA_STATUS, data);
  check(data[23:16] == 8'd2, $sformatf("DMA_STATUS %s: failed or refused loads not 2", hex32(data)
        ));
endtask

// ============================================================================
// Clamp faults waiting at a CTRL.CLAMP_CLEAR
// ============================================================================

// The block posts the clamp faults of many electrodes in no specified
// order, so the model keeps every bit whose fault may still wait at the
// clear. Read the bits back before the electrodes clamp again: a cleared
// one lost its fault before the clear, and its next clamp posts a fault
// more than the model counts.
task automatic watch_clamp_clear(input int unsigned epoch);
  longint        watch;
  longint        watch_end;
  longint        left_max;
  int            left;
  logic   [31:0] data;

  watch = bcy_model_param("clamp_watch");
  if (watch < 0) begin
    return;
  end
  watch_end = bcy_model_param("clamp_watch_end");
  left_max  = bcy_model_param("clamp_left_max");
  check(watch_end > watch && left_max >= 0 && left_max < N_ELEC, $sformatf(
        "clamp_watch %0d needs clamp_watch_end and clamp_left_max", watch));
  wait_cycle_of(longint'(watch), epoch);
  if (reset_count != epoch) begin
    return;
  end

  left = 0;
  for (int i = 0; i < N_ELEC / 32; i++) begin
    reg_read(REG_CLAMP_STICKY + REG_ADDR_W'(header("BCY_REG_CLAMP_STICKY_STRIDE") * i), data);
    left += 32 - $countones(data);
  end
  if (reset_count != epoch) begin
    return;
  end
  check(longint'(tick) < watch_end, $sformatf(
        "CLAMP_STICKY read back by tick %0d, after the next clamps at %0d", tick, watch_end));
  check(longint'(left) <= left_max, $sformatf(
        "CTRL.CLAMP_CLEAR cleared %0d of %0d sticky bits, at most %0d clamp faults can have left",
        left,
        N_ELEC,
        left_max
        ));
  clamp_refaults = left;
  $display(
      "clamp clear: %0d of %0d sticky bits cleared, %0d kept for waiting faults, read by tick %0d",
      left, N_ELEC, N_ELEC - left, tick);
endtask

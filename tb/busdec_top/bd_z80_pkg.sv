// Z80 bus-functional model for the kestrel_busdec bench: the Z80 CPU User Manual (Zilog), chapter
// "Architectural Overview", section "Timing", edge by edge as the specification's Z80 timing table has it:
// fetch with refresh, memory read/write, I/O with its automatic TW, interrupt acknowledge with two automatic
// wait states, bus request; WAIT from a wait-state generator. An instruction interpreter gives realistic
// M-cycle sequences; pin delays, CLK ringing, sub-filter glitches and planted protocol violations.
package bd_z80_pkg;
  import busdec_pkg::*;
  import km_bench_pkg::*;

  // bit positions of the pins in the packed pins_t (first member highest)
  localparam int unsigned P_DATA = 0;
  localparam int unsigned P_ADDR = 8;
  localparam int unsigned P_NMI = 24;
  localparam int unsigned P_INT = 25;
  localparam int unsigned P_RESET = 26;
  localparam int unsigned P_BUSAK = 27;
  localparam int unsigned P_HALT = 28;
  localparam int unsigned P_WAIT = 29;
  localparam int unsigned P_RFSH = 30;
  localparam int unsigned P_WR = 31;
  localparam int unsigned P_RD = 32;
  localparam int unsigned P_IORQ = 33;
  localparam int unsigned P_MREQ = 34;
  localparam int unsigned P_M1 = 35;
  localparam int unsigned P_CLK = 36;

  localparam longint unsigned SAMPLE_PS = 2500;  // core clock period
  localparam longint unsigned EDGE_PHASE_PS = 1250;  // core rising edges at 1250 + 2500 k ps
  localparam longint unsigned DLY_MIN_PS = 10000;  // strobe delay after a CLK edge
  localparam longint unsigned SKEW_PS = 2000;  // bit-to-bit skew of address and data
  localparam longint unsigned ORDER_PS = 3000;  // refresh address, IORQ and RFSH's rise after MREQ's rise
  localparam longint unsigned HOLD_MAX_PS = 4000;  // read data hold after RD rises
  localparam longint unsigned WDATA_HOLD_PS = 8000;  // write data hold after WR rises
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam logic [7:0] FLOAT_DATA = 8'hFF;  // pulled-up data bus

  typedef enum int {
    FAULT_NONE,
    FAULT_RD_WR,
    FAULT_REQ_BOTH,
    FAULT_NO_CLK,
    FAULT_WDATA
  } fault_e;

  // one bus cycle as the model drove it, with the counts the specification's table gives for it
  typedef struct {
    cycle_type_e ctype;
    logic [15:0] addr;
    logic [7:0]  data;
    bit          check_data;
    int unsigned t_states;
    int unsigned waits;
    bit          busak;
  } bus_cycle_t;

  typedef struct {
    longint unsigned offset;
    int unsigned     pin;
    bit              value;
  } change_t;

  class bd_z80;
    virtual bd_z80_if bus;
    km_xorshift rng;
    int unsigned filter_len;
    longint unsigned half_ps;
    longint unsigned dly_max_ps;
    // knobs
    int unsigned wait_percent;
    int unsigned wait_max;
    int unsigned ring_percent;
    int unsigned glitch_per_half;  // glitch attempts per half T-state (0: none)
    // board requests
    bit int_line;  // the device holds INT low until acknowledged
    bit nmi_pending;
    bit busrq;
    int unsigned dma_cycles;
    bit reset_line;
    fault_e fault_next;
    longint unsigned clkstop_ps;  // nonzero: hold CLK high this long before the next instruction
    bit stop_cpu;  // the run loop returns at the next instruction boundary
    // state
    logic [7:0] mem[65536];
    logic [15:0] pc;
    logic [15:0] sp;
    logic [15:0] bc;
    logic [15:0] iy;
    logic [7:0] acc;
    logic [7:0] i_reg;
    logic [7:0] r_reg;
    bit int_enable;
    bit halted;
    bit busak_now;
    bus_cycle_t log_q[$];
    longint unsigned cycles_driven;
    longint unsigned glitches;
    longint unsigned rings;
    longint unsigned faults;
    longint unsigned type_count[NUM_TYPES];
    // timing of the current half T-state for the glitch injector
    change_t changes[$];
    longint unsigned half_start;
    longint unsigned last_change[PINS_W];
    longint unsigned next_change[PINS_W];
    bit clk_level;
    int glitch_pin;  // the pin the injector holds inverted now, -1 for none

    function new(virtual bd_z80_if bus_arg, int unsigned seed, int unsigned filter_len_arg,
                 int unsigned clk_mhz_x10);
      bus = bus_arg;
      rng = new(64'h0B80_0000_0000_0080 ^ longint'(seed));
      filter_len = filter_len_arg;
      set_clock(clk_mhz_x10);
      wait_percent = 30;
      wait_max = 2;
      ring_percent = 30;
      glitch_per_half = 1;
      int_line = 0;
      nmi_pending = 0;
      busrq = 0;
      dma_cycles = 0;
      reset_line = 1;
      fault_next = FAULT_NONE;
      clkstop_ps = 0;
      stop_cpu = 0;
      cycles_driven = 0;
      glitches = 0;
      rings = 0;
      faults = 0;
      foreach (type_count[y]) type_count[y] = 0;
      glitch_pin = -1;
      foreach (last_change[b]) begin
        last_change[b] = 0;
        next_change[b] = NEVER;
      end
      load_program();
      cpu_reset();
    endfunction

    // CLK in tenths of MHz: 25, 40, 80, 200
    function void set_clock(int unsigned clk_mhz_x10);
      half_ps = 64'd5_000_000 / clk_mhz_x10;
      dly_max_ps = half_ps * 3 / 10;
      if (dly_max_ps < DLY_MIN_PS + 2000) dly_max_ps = DLY_MIN_PS + 2000;
    endfunction

    function void cpu_reset();
      pc = '0;
      sp = 16'hFFFF;
      bc = '0;
      iy = 16'hA000;
      acc = '0;
      i_reg = '0;
      r_reg = '0;
      int_enable = 0;
      halted = 0;
    endfunction

    // The program: realistic M1, read, write and I/O sequences with every prefix, a call, a jump loop,
    // an IM 1 interrupt handler at 0x38 and an NMI handler at 0x66.
    function void load_program();
      logic [7:0] code[] = '{
          8'h31,
          8'h00,
          8'hF0,  // 0000 LD SP,F000
          8'h01,
          8'h34,
          8'h12,  // 0003 LD BC,1234
          8'hFB,  // 0006 EI
          8'h3E,
          8'h5A,  // 0007 LD A,5A
          8'h32,
          8'h00,
          8'h80,  // 0009 LD (8000),A
          8'h3A,
          8'h00,
          8'h80,  // 000C LD A,(8000)
          8'hD3,
          8'h10,  // 000F OUT (10),A
          8'hDB,
          8'h11,  // 0011 IN A,(11)
          8'hC5,  // 0013 PUSH BC
          8'hC1,  // 0014 POP BC
          8'hCB,
          8'h47,  // 0015 BIT 0,A
          8'hDD,
          8'h21,
          8'h00,
          8'h90,  // 0017 LD IX,9000
          8'hED,
          8'h78,  // 001B IN A,(C)
          8'hED,
          8'h79,  // 001D OUT (C),A
          8'hFD,
          8'h77,
          8'h05,  // 001F LD (IY+5),A
          8'hCD,
          8'h40,
          8'h00,  // 0022 CALL 0040
          8'h18,
          8'h02,  // 0025 JR 0029
          8'h00,
          8'h00,  // 0027
          8'h3C,  // 0029 INC A
          8'hC3,
          8'h07,
          8'h00  // 002A JP 0007
      };
      for (int k = 0; k < 65536; k++) mem[k] = 8'(k * 37 + (k >> 8));
      foreach (code[k]) mem[k] = code[k];
      mem[16'h0038] = 8'hFB;  // EI
      mem[16'h0039] = 8'hED;  // RETI
      mem[16'h003A] = 8'h4D;
      mem[16'h0040] = 8'h3C;  // INC A
      mem[16'h0041] = 8'hC9;  // RET
      mem[16'h0066] = 8'hED;  // RETN
      mem[16'h0067] = 8'h45;
    endfunction

    // the subroutine at 0x40 halts until an interrupt
    function void plant_halt();
      mem[16'h0040] = 8'h76;
    endfunction

    // -----------------------------------------------------------------------------------------
    // half T-state scheduling
    // -----------------------------------------------------------------------------------------
    function longint unsigned dly();
      return DLY_MIN_PS + rng.urange(0, int'(dly_max_ps - DLY_MIN_PS));
    endfunction

    function void at(longint unsigned offset, int unsigned pin, bit value);
      change_t change;
      change.offset = offset;
      change.pin = pin;
      change.value = value;
      changes.push_back(change);
    endfunction

    function void at_addr(longint unsigned offset, logic [15:0] value);
      for (int b = 0; b < 16; b++) at(offset + rng.urange(0, SKEW_PS), P_ADDR + b, value[b]);
    endfunction

    function void at_data(longint unsigned offset, logic [7:0] value);
      for (int b = 0; b < 8; b++) at(offset + rng.urange(0, SKEW_PS), P_DATA + b, value[b]);
    endfunction

    // no pin change at a core clock edge: the DUT and the reference model sample the same value
    task automatic set_pin(int unsigned pin, bit value);
      pins_t current;
      if ($time % SAMPLE_PS == EDGE_PHASE_PS) #1;
      current = bus.level;
      current[pin] = value;
      bus.level = current;
    endtask

    // Apply the changes of one half T-state: the CLK edge at its start (with ringing), then the rest in
    // time order; glitches may come from the injector meanwhile, away from every real change.
    task automatic run_half(bit clk_high);
      change_t sorted[$];
      longint unsigned elapsed;
      longint unsigned ring_at;
      longint unsigned ring_len;
      half_start = $time;
      clk_level = clk_high;
      sorted = changes;
      changes.delete();
      sorted.sort(c) with (c.offset);
      foreach (next_change[b]) next_change[b] = NEVER;
      foreach (sorted[k])
        if (next_change[sorted[k].pin] == NEVER) next_change[sorted[k].pin] = half_start + sorted[k].offset;
      set_pin(P_CLK, clk_high);
      last_change[P_CLK] = $time;
      elapsed = $time - half_start;
      if (rng.chance(ring_percent)) begin
        // ringing: the CLK pin swings back for less than FILTER_LEN - 1 samples just after the edge
        ring_at  = rng.urange(200, 1500);
        ring_len = rng.urange(300, int'((filter_len - 1) * SAMPLE_PS) - 300);
        #(ring_at);
        set_pin(P_CLK, !clk_high);
        #(ring_len);
        set_pin(P_CLK, clk_high);
        last_change[P_CLK] = $time;
        rings++;
        elapsed = $time - half_start;
      end
      foreach (sorted[k]) begin
        if (sorted[k].offset > elapsed) begin
          #(sorted[k].offset - elapsed);
          elapsed = sorted[k].offset;
        end
        set_pin(sorted[k].pin, sorted[k].value);
        last_change[sorted[k].pin] = $time;
        next_change[sorted[k].pin] = NEVER;
        for (int j = k + 1; j < sorted.size(); j++)
        if (sorted[j].pin == sorted[k].pin) begin
          next_change[sorted[k].pin] = half_start + sorted[j].offset;
          break;
        end
        elapsed = $time - half_start;
      end
      if (half_ps > elapsed) #(half_ps - elapsed);
    endtask

    // One T-state: the high half (changes queued by `high`) and the low half (queued by the caller after)
    task automatic t_high();
      run_half(1);
    endtask

    task automatic t_low();
      run_half(0);
    endtask

    // Glitch injector: short pulses on random pins, at least FILTER_LEN + 1 samples from every real change of
    // that pin and from the next half T-state's changes; each covers at most FILTER_LEN - 1 samples.
    task automatic glitch_loop();
      longint unsigned margin;
      longint unsigned len;
      longint unsigned limit;
      int unsigned pin;
      pins_t current;
      margin = (filter_len + 1) * SAMPLE_PS;
      forever begin
        #(rng.urange(int'(half_ps / 4), int'(half_ps)));
        if (glitch_per_half == 0) continue;
        pin   = rng.urange(0, PINS_W - 1);
        len   = rng.urange(300, int'((filter_len - 1) * SAMPLE_PS) - 300);
        limit = half_start + half_ps + ((pin == P_CLK) ? 0 : DLY_MIN_PS);
        if ($time < last_change[pin] + margin || $time + len + margin > limit ||
            (next_change[pin] != NEVER && $time + len + margin > next_change[pin]))
          continue;
        current = bus.level;
        glitch_pin = pin;
        set_pin(pin, !current[pin]);
        #(len);
        set_pin(pin, current[pin]);
        glitch_pin = -1;
        glitches++;
      end
    endtask

    // -----------------------------------------------------------------------------------------
    // M-cycles
    // -----------------------------------------------------------------------------------------
    function void log_cycle(cycle_type_e ctype, logic [15:0] addr, logic [7:0] data, bit check_data,
                            int unsigned t_states, int unsigned waits);
      bus_cycle_t entry;
      entry.ctype = ctype;
      entry.addr = addr;
      entry.data = data;
      entry.check_data = check_data;
      entry.t_states = t_states;
      entry.waits = waits;
      entry.busak = busak_now;
      log_q.push_back(entry);
      cycles_driven++;
      type_count[ctype]++;
    endfunction

    function int unsigned draw_waits();
      return rng.chance(wait_percent) ? rng.urange(1, wait_max) : 0;
    endfunction

    // wait states Tw: WAIT low from the caller's T-state over every sampled falling edge but the last
    task automatic wait_states(int unsigned count);
      for (int w = 1; w <= int'(count); w++) begin
        if (w == int'(count)) at(dly(), P_WAIT, 1);
        t_high();
        t_low();
      end
    endtask

    task automatic refresh_t3_t4();
      logic [15:0] raddr;
      longint unsigned up;
      raddr = {i_reg, r_reg};
      r_reg = {r_reg[7], 7'(r_reg[6:0] + 1)};
      log_cycle(TYPE_REFRESH, raddr, FLOAT_DATA, 0, 1, 0);
      up = dly();
      at(up, P_MREQ, 1);
      at(up + rng.urange(0, 1000), P_RD, 1);
      at(up + rng.urange(0, 1000), P_M1, 1);
      // RFSH falls after the same CLK edge with its own delay: before or after MREQ, RD and M1 rise
      at(dly(), P_RFSH, 0);
      at(up + ORDER_PS, P_IORQ, 1);
      at_addr(up + ORDER_PS, raddr);
      at_data(up + rng.urange(0, HOLD_MAX_PS), FLOAT_DATA);
      t_high();  // T3
      at(dly(), P_MREQ, 0);
      t_low();
      t_high();  // T4
      up = dly();
      at(up, P_MREQ, 1);
      at(up + ORDER_PS, P_RFSH, 1);
      t_low();
    endtask

    // opcode fetch at `addr`; returns the opcode
    task automatic fetch(logic [15:0] addr, output logic [7:0] opcode);
      int unsigned waits;
      waits  = draw_waits();
      opcode = mem[addr];
      log_cycle(TYPE_FETCH, addr, opcode, 1, 2 + waits, waits);
      at_addr(dly(), addr);
      at(dly(), P_M1, 0);
      t_high();  // T1
      at(dly(), P_MREQ, 0);
      at(dly(), P_RD, 0);
      t_low();
      if (waits != 0) at(dly(), P_WAIT, 0);
      at_data(dly(), opcode);
      t_high();  // T2
      t_low();
      wait_states(waits);
      refresh_t3_t4();
    endtask

    task automatic mem_read(logic [15:0] addr, output logic [7:0] data);
      int unsigned waits;
      bit fault_rw;
      bit fault_both;
      longint unsigned up;
      waits = draw_waits();
      data = mem[addr];
      fault_rw = (fault_next == FAULT_RD_WR);
      fault_both = (fault_next == FAULT_REQ_BOTH);
      log_cycle(TYPE_MEM_RD, addr, data, 1, 2 + waits, waits);
      if (fault_rw || fault_both) begin
        fault_next = FAULT_NONE;
        faults++;
      end
      at_addr(dly(), addr);
      t_high();  // T1
      at(dly(), P_MREQ, 0);
      at(dly(), P_RD, 0);
      t_low();
      if (waits != 0) at(dly(), P_WAIT, 0);
      at_data(dly(), data);
      if (fault_both) at(dly(), P_IORQ, 0);
      t_high();  // T2
      if (fault_rw) at(dly(), P_WR, 0);
      t_low();
      wait_states(waits);
      t_high();  // T3
      up = dly();
      at(up, P_MREQ, 1);
      at(up + rng.urange(0, 1000), P_RD, 1);
      if (fault_rw) at(up + rng.urange(0, 1000), P_WR, 1);
      if (fault_both) at(up + rng.urange(0, 1000), P_IORQ, 1);
      at_data(up + rng.urange(0, HOLD_MAX_PS), FLOAT_DATA);
      t_low();
    endtask

    task automatic mem_write(logic [15:0] addr, logic [7:0] data);
      int unsigned waits;
      bit fault_wd;
      longint unsigned up;
      logic [7:0] late_data;
      waits = draw_waits();
      fault_wd = (fault_next == FAULT_WDATA);
      if (fault_wd) begin
        fault_next = FAULT_NONE;
        faults++;
      end
      late_data = fault_wd ? ~data : data;
      log_cycle(TYPE_MEM_WR, addr, late_data, 1, 2 + waits, waits);
      at_addr(dly(), addr);
      at_data(dly(), data);
      t_high();  // T1
      at(dly(), P_MREQ, 0);
      t_low();
      if (waits != 0) at(dly(), P_WAIT, 0);
      t_high();  // T2
      at(dly(), P_WR, 0);
      t_low();
      wait_states(waits);
      // a faulty board changes the data while WR is low
      if (fault_wd) at_data(dly(), late_data);
      t_high();  // T3
      up = dly();
      at(up, P_MREQ, 1);
      at(up + rng.urange(0, 1000), P_WR, 1);
      at_data(up + WDATA_HOLD_PS, FLOAT_DATA);
      t_low();
      mem[addr] = late_data;
    endtask

    task automatic io_cycle(bit is_write, logic [15:0] port, inout logic [7:0] data);
      int unsigned waits;
      longint unsigned up;
      waits = draw_waits();
      if (!is_write) data = 8'(port[7:0] ^ 8'hA5 ^ r_reg);
      log_cycle(is_write ? TYPE_IO_WR : TYPE_IO_RD, port, data, 1, 2 + waits, waits);
      at_addr(dly(), port);
      if (is_write) at_data(dly(), data);
      t_high();  // T1
      t_low();
      at(dly(), P_IORQ, 0);
      at(dly(), is_write ? P_WR : P_RD, 0);
      t_high();  // T2
      t_low();
      if (waits != 0) at(dly(), P_WAIT, 0);
      if (!is_write) at_data(dly(), data);
      t_high();  // TW
      t_low();
      wait_states(waits);
      t_high();  // T3
      up = dly();
      at(up, P_IORQ, 1);
      at(up + rng.urange(0, 1000), is_write ? P_WR : P_RD, 1);
      at_data(up + (is_write ? WDATA_HOLD_PS : rng.urange(0, HOLD_MAX_PS)), FLOAT_DATA);
      t_low();
    endtask

    task automatic inta(output logic [7:0] vector);
      int unsigned waits;
      waits  = draw_waits();
      vector = 8'hFF;
      log_cycle(TYPE_INTA, pc, vector, 1, 2 + waits, waits);
      at_addr(dly(), pc);
      at(dly(), P_M1, 0);
      t_high();  // T1
      t_low();
      t_high();  // T2
      t_low();
      t_high();  // Tw*1
      at(dly(), P_IORQ, 0);
      t_low();
      // the device releases INT when it sees the acknowledge and puts the vector on the bus
      int_line = 0;
      at(dly(), P_INT, 1);
      if (waits != 0) at(dly(), P_WAIT, 0);
      at_data(dly(), vector);
      t_high();  // Tw*2
      t_low();
      wait_states(waits);
      refresh_t3_t4();
    endtask

    // a strobe with no CLK edge: a short MREQ pulse in the middle of a half T-state
    task automatic no_clk_pulse();
      longint unsigned mid;
      mid = half_ps / 2;
      // far from both CLK edges only at 8 MHz and below
      if (half_ps < 50000) return;
      log_cycle(TYPE_OTHER, bus.level.addr, 8'h00, 0, 0, 0);
      at(mid - 7500, P_MREQ, 0);
      at(mid + 7500, P_MREQ, 1);
      t_high();
      t_low();
      faults++;
    endtask

    task automatic idle_t(int unsigned count);
      repeat (count) begin
        t_high();
        t_low();
      end
    endtask

    // -----------------------------------------------------------------------------------------
    // directed drive, pin sample by pin sample (glitch injector and ringing off, run() returned)
    // -----------------------------------------------------------------------------------------
    pins_t wave[$];  // entry s: the pin sample of the s-th core cycle of the directed drive

    // `pin` at `value` from pin sample `first` to the end of the wave
    function void wave_from(int unsigned first, int unsigned pin, bit value);
      pins_t level;
      for (int unsigned s = first; s < wave.size(); s++) begin
        level      = wave[s];
        level[pin] = value;
        wave[s]    = level;
      end
    endfunction

    function void wave_addr_from(int unsigned first, logic [15:0] value);
      for (int b = 0; b < 16; b++) wave_from(first, P_ADDR + b, value[b]);
    endfunction

    function void wave_data_from(int unsigned first, logic [7:0] value);
      for (int b = 0; b < 8; b++) wave_from(first, P_DATA + b, value[b]);
    endfunction

    // Each entry set between two core edges, so that the next edge samples it
    task automatic drive_wave();
      if ($time % SAMPLE_PS != 0) #(SAMPLE_PS - $time % SAMPLE_PS);
      foreach (wave[s]) begin
        bus.level = wave[s];
        #(SAMPLE_PS);
      end
    endtask

    // An opcode fetch of 0x3E at 0x0100, its refresh, and a memory read of 0x55 at 0x0101, between idle
    // T-states, at the current CLK (a whole number of samples a half T-state). Every change comes DLY samples
    // after its CLK edge; read data stays one sample after RD rises. MREQ, RD and M1 rise in pin sample p,
    // DLY after T3's rising edge. RFSH falls in sample p - 1; or, with `mreq_glitch`, in sample p + 1, where
    // MREQ goes low again for FILTER_LEN - 1 samples.
    task automatic fetch_read_rfsh_order(bit mreq_glitch);
      localparam int unsigned DLY = 4;
      localparam int unsigned IDLE_BEFORE = 2;
      localparam int unsigned IDLE_AFTER = 3;
      localparam int unsigned BUS_TSTATES = 7;  // the fetch with its refresh, then the read
      localparam logic [15:0] FETCH_ADDR = 16'h0100;
      localparam logic [7:0] OPCODE = 8'h3E;
      localparam logic [7:0] READ_DATA = 8'h55;
      int unsigned half;
      int unsigned tstate;
      int unsigned fetch_t1;
      int unsigned read_t1;
      int unsigned rise_p;
      logic [15:0] raddr;
      pins_t idle;
      half = int'(half_ps / SAMPLE_PS);
      tstate = 2 * half;
      idle = '1;
      idle.clk = 0;
      idle.addr = '0;
      idle.data = FLOAT_DATA;
      idle.reset = reset_line;
      wave.delete();
      repeat ((IDLE_BEFORE + BUS_TSTATES + IDLE_AFTER) * tstate) wave.push_back(idle);
      for (int unsigned k = 0; k < IDLE_BEFORE + BUS_TSTATES + IDLE_AFTER; k++) begin
        wave_from(k * tstate, P_CLK, 1);
        wave_from(k * tstate + half, P_CLK, 0);
      end
      // opcode fetch T1 to T3, refresh T3 and T4
      fetch_t1 = IDLE_BEFORE * tstate;
      rise_p = fetch_t1 + 2 * tstate + DLY;
      raddr = {i_reg, r_reg};
      wave_addr_from(fetch_t1 + DLY, FETCH_ADDR);
      wave_from(fetch_t1 + DLY, P_M1, 0);
      wave_from(fetch_t1 + half + DLY, P_MREQ, 0);
      wave_from(fetch_t1 + half + DLY, P_RD, 0);
      wave_data_from(fetch_t1 + tstate + half + DLY, OPCODE);
      wave_from(rise_p, P_MREQ, 1);
      wave_from(rise_p, P_RD, 1);
      wave_from(rise_p, P_M1, 1);
      wave_data_from(rise_p + 1, FLOAT_DATA);
      if (mreq_glitch) begin
        wave_from(rise_p + 1, P_RFSH, 0);
        wave_from(rise_p + 1, P_MREQ, 0);
        wave_from(rise_p + filter_len, P_MREQ, 1);
      end else begin
        wave_from(rise_p - 1, P_RFSH, 0);
      end
      wave_addr_from(rise_p + 1, raddr);
      wave_from(fetch_t1 + 2 * tstate + half + DLY, P_MREQ, 0);
      wave_from(fetch_t1 + 3 * tstate + half + DLY, P_MREQ, 1);
      wave_from(fetch_t1 + 4 * tstate + DLY, P_RFSH, 1);
      // memory read T1 to T3
      read_t1 = fetch_t1 + 4 * tstate;
      wave_addr_from(read_t1 + DLY, FETCH_ADDR + 16'h1);
      wave_from(read_t1 + half + DLY, P_MREQ, 0);
      wave_from(read_t1 + half + DLY, P_RD, 0);
      wave_data_from(read_t1 + tstate + half + DLY, READ_DATA);
      wave_from(read_t1 + 2 * tstate + half + DLY, P_MREQ, 1);
      wave_from(read_t1 + 2 * tstate + half + DLY, P_RD, 1);
      wave_data_from(read_t1 + 2 * tstate + half + DLY + 1, FLOAT_DATA);
      // the cycles as the specification's count table gives them
      log_cycle(TYPE_FETCH, FETCH_ADDR, OPCODE, 1, 2, 0);
      log_cycle(TYPE_REFRESH, raddr, FLOAT_DATA, 0, 1, 0);
      log_cycle(TYPE_MEM_RD, FETCH_ADDR + 16'h1, READ_DATA, 1, 2, 0);
      r_reg = {r_reg[7], 7'(r_reg[6:0] + 1)};
      drive_wave();
    endtask

    // -----------------------------------------------------------------------------------------
    // instruction interpreter
    // -----------------------------------------------------------------------------------------
    task automatic read_pc(output logic [7:0] data);
      mem_read(pc, data);
      pc++;
    endtask

    task automatic push16(logic [15:0] value);
      sp--;
      mem_write(sp, value[15:8]);
      sp--;
      mem_write(sp, value[7:0]);
    endtask

    task automatic pop16(output logic [15:0] value);
      logic [7:0] low;
      logic [7:0] high;
      mem_read(sp, low);
      sp++;
      mem_read(sp, high);
      sp++;
      value = {high, low};
    endtask

    task automatic execute();
      logic [ 7:0] op;
      logic [ 7:0] op2;
      logic [ 7:0] low;
      logic [ 7:0] high;
      logic [ 7:0] data;
      logic [15:0] value;
      fetch(pc, op);
      pc++;
      case (op)
        8'h3E:   read_pc(acc);
        8'h32: begin
          read_pc(low);
          read_pc(high);
          mem_write({high, low}, acc);
        end
        8'h3A: begin
          read_pc(low);
          read_pc(high);
          mem_read({high, low}, acc);
        end
        8'hD3: begin
          read_pc(low);
          data = acc;
          io_cycle(1, {acc, low}, data);
        end
        8'hDB: begin
          read_pc(low);
          io_cycle(0, {acc, low}, acc);
        end
        8'hC5: begin
          idle_t(1);
          push16(bc);
        end
        8'hC1:   pop16(bc);
        8'h01: begin
          read_pc(low);
          read_pc(high);
          bc = {high, low};
        end
        8'h31: begin
          read_pc(low);
          read_pc(high);
          sp = {high, low};
        end
        8'hC3: begin
          read_pc(low);
          read_pc(high);
          pc = {high, low};
        end
        8'hCD: begin
          read_pc(low);
          read_pc(high);
          idle_t(1);
          push16(pc);
          pc = {high, low};
        end
        8'hC9:   pop16(pc);
        8'h18: begin
          read_pc(low);
          idle_t(5);
          pc = pc + {{8{low[7]}}, low};
        end
        8'h76: begin
          halted = 1;
          pc--;  // the CPU fetches the HALT address again (NOPs) until an interrupt
        end
        8'hFB:   int_enable = 1;
        8'hF3:   int_enable = 0;
        8'h3C:   acc++;
        8'hCB: begin
          fetch(pc, op2);
          pc++;
        end
        8'hDD: begin
          fetch(pc, op2);
          pc++;
          if (op2 == 8'h21) begin
            read_pc(low);
            read_pc(high);
          end
        end
        8'hED: begin
          fetch(pc, op2);
          pc++;
          case (op2)
            8'h78:   io_cycle(0, bc, acc);
            8'h79: begin
              data = acc;
              io_cycle(1, bc, data);
            end
            8'h4D, 8'h45: begin
              pop16(pc);
              int_enable = 1;
            end
            default: ;
          endcase
        end
        8'hFD: begin
          fetch(pc, op2);
          pc++;
          if (op2 == 8'h77) begin
            read_pc(low);
            idle_t(5);
            mem_write(iy + {{8{low[7]}}, low}, acc);
          end
        end
        default: ;
      endcase
    endtask

    // HALT pin: low after the HALT fetch, up again when an interrupt ends it
    task automatic halt_loop();
      logic [7:0] op;
      at(dly(), P_HALT, 0);
      t_high();
      t_low();
      while (!nmi_pending && !(int_line && int_enable) && !stop_cpu && reset_line) fetch(pc, op);
      at(dly(), P_HALT, 1);
      halted = 0;
      pc++;
    endtask

    task automatic bus_release();
      logic [7:0] data;
      // BUSAK low at the start of a T-state after the current M-cycle; strobes float (pulled up)
      at(dly(), P_BUSAK, 0);
      t_high();
      t_low();
      busak_now = 1;
      // another master's cycles while the bus is released
      for (int k = 0; k < int'(dma_cycles); k++) begin
        if (rng.chance(50)) mem_read(16'hC000 + 16'(rng.urange(0, 255)), data);
        else mem_write(16'hC000 + 16'(rng.urange(0, 255)), 8'(rng.rnd32()));
        idle_t(1);
      end
      while (busrq) idle_t(1);
      busak_now = 0;
      at(dly(), P_BUSAK, 1);
      t_high();
      t_low();
    endtask

    // the CPU's main loop: instructions, interrupts, bus requests and reset, until stop_cpu
    task automatic run();
      logic [7:0] vector;
      forever begin
        if (stop_cpu) return;
        if (!reset_line) begin
          // RESET low: no bus cycles, strobes high; the CPU restarts from 0 when it goes high
          while (!reset_line && !stop_cpu) idle_t(1);
          if (stop_cpu) return;
          cpu_reset();
          idle_t(2);
          continue;
        end
        if (clkstop_ps != 0) begin
          // a static CPU with its clock held high
          t_high();
          #(clkstop_ps);
          clkstop_ps = 0;
          t_low();
        end
        if (busrq) begin
          bus_release();
          continue;
        end
        if (fault_next == FAULT_NO_CLK) begin
          fault_next = FAULT_NONE;
          no_clk_pulse();
        end
        if (nmi_pending) begin
          nmi_pending = 0;
          fetch(pc, vector);  // the manual's NMI response: an M1 whose opcode is ignored
          idle_t(1);
          push16(pc);
          pc = 16'h0066;
          continue;
        end
        if (int_line && int_enable) begin
          int_enable = 0;
          inta(vector);
          idle_t(1);
          push16(pc);
          pc = 16'h0038;
          continue;
        end
        $display("%0t cpu pc %h reset %b int %b nmi %b", $time, pc, reset_line, int_line, nmi_pending);
        execute();
        if (halted) halt_loop();
      end
    endtask

    // board-side pins that are not the CPU's: INT, NMI and RESET change at once, away from core edges
    task automatic drive_line(int unsigned pin, bit value);
      while (glitch_pin == int'(pin)) #(SAMPLE_PS);
      set_pin(pin, value);
      last_change[pin] = $time;
    endtask

    task automatic raise_int();
      int_line = 1;
      drive_line(P_INT, 0);
    endtask

    task automatic pulse_nmi();
      drive_line(P_NMI, 0);
      nmi_pending = 1;
      #(4 * half_ps);
      drive_line(P_NMI, 1);
    endtask

    task automatic set_reset(bit level_high);
      reset_line = level_high;
      drive_line(P_RESET, level_high);
    endtask

    // idle levels: strobes high, data pulled up, RESET as `reset_line`
    function void idle_levels();
      pins_t value;
      value = '1;
      value.clk = 0;
      value.addr = '0;
      value.reset = reset_line;
      bus.level = value;
      busak_now = 0;
    endfunction
  endclass

endpackage

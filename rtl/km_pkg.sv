// kestrel-match shared definitions: record layout, register map, state and cause encodings.
// Every unit and the benches take field positions and codes from here; no other file repeats them.
package km_pkg;

  // ---------------------------------------------------------------------------------------------
  // Widths that are fixed by the record format and the register map
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned DATA_W = 32;  // record data beat; WIDTH pins are zero-extended to this
  localparam int unsigned RECORD_W = 128;  // one capture record, four stream beats
  localparam int unsigned BEAT_W = 32;  // AXI4-Stream TDATA and AXI4-Lite data width
  localparam int unsigned BEATS_PER_RECORD = 4;
  localparam int unsigned STAMP_W = 24;  // free-running strobe-time counter
  localparam int unsigned DELTA_W = 16;  // strobe-time delta field, signed, saturating
  localparam int unsigned SKEW_W = 8;  // aligner skew counter, signed, saturating at +/-127
  localparam int unsigned SKEW_FIELD_W = 4;  // skew field of the record, signed, saturating
  localparam int unsigned OFFSET_W = 4;  // strobe offset, 0..15 samples
  localparam int unsigned PERIOD_W = 13;  // period registers and counters, up to 4097
  localparam int unsigned COUNT_W = 32;  // cycle, pair and mismatch counters
  localparam int unsigned VCOUNT_W = 16;  // violation counters
  localparam int unsigned POST_LEN_W = 16;  // POST_LEN register
  localparam int unsigned NUM_COND = 4;  // conditional don't-care mask sets

  // ---------------------------------------------------------------------------------------------
  // Record layout (bit positions inside the 128-bit record; beat k is bits 32k+31:32k)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned REC_A_LSB = 0;
  localparam int unsigned REC_B_LSB = 32;
  localparam int unsigned REC_STAMP_LSB = 64;
  localparam int unsigned REC_FLAGS_LSB = 96;
  // positions inside beat 3 (the flags word)
  localparam int unsigned FLAG_A_VALID = 31;
  localparam int unsigned FLAG_B_VALID = 30;
  localparam int unsigned FLAG_MISMATCH = 29;
  localparam int unsigned FLAG_TRIGGER = 28;
  localparam int unsigned FLAG_ALIGN_LOST = 27;
  localparam int unsigned FLAG_VIOL_A = 26;
  localparam int unsigned FLAG_VIOL_B = 25;
  localparam int unsigned FLAG_MASKED_DIFF = 24;
  localparam int unsigned FLAG_SKEW_LSB = 20;  // 23:20 signed skew
  localparam int unsigned FLAG_DELTA_LSB = 0;  // 15:0 signed strobe-time delta B-A

  // ---------------------------------------------------------------------------------------------
  // Monitor control state
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MON_IDLE      = 2'd0,
    MON_ARMED     = 2'd1,
    MON_TRIGGERED = 2'd2
  } mon_state_e;

  // ---------------------------------------------------------------------------------------------
  // Trigger causes: bit positions in TRIG_ENABLE and TRIG_CAUSE
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CAUSE_MISMATCH = 0;
  localparam int unsigned CAUSE_ALIGN_LOST = 1;
  localparam int unsigned CAUSE_TIMEOUT = 2;
  localparam int unsigned CAUSE_VIOLATION = 3;
  localparam int unsigned CAUSE_SOFTWARE = 4;
  localparam int unsigned CAUSE_EXTERNAL = 5;
  localparam int unsigned NUM_CAUSES = 6;
  localparam logic [NUM_CAUSES-1:0] TRIG_ENABLE_RESET = 6'b01_0011;  // mismatch, align lost, software

  // ---------------------------------------------------------------------------------------------
  // Ways a capture ends (END_REASON)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    END_NONE     = 3'd0,
    END_POST_LEN = 3'd1,
    END_OVERFLOW = 3'd2,
    END_TIMEOUT  = 3'd3,
    END_DISARM   = 3'd4
  } end_reason_e;

  // ---------------------------------------------------------------------------------------------
  // Sticky events: bit positions in EVENTS and IRQ_ENABLE
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EV_DIVERGED = 0;
  localparam int unsigned EV_ALIGN_LOST = 1;
  localparam int unsigned EV_TIMEOUT_A = 2;
  localparam int unsigned EV_TIMEOUT_B = 3;
  localparam int unsigned EV_VIOL_A = 4;
  localparam int unsigned EV_VIOL_B = 5;
  localparam int unsigned EV_TRIGGERED = 6;
  localparam int unsigned EV_CAPTURE_DONE = 7;
  localparam int unsigned EV_OVERFLOW = 8;
  localparam int unsigned NUM_EVENTS = 9;

  // ---------------------------------------------------------------------------------------------
  // CMD register bits (write-only, always writable)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CMD_ARM = 0;
  localparam int unsigned CMD_DISARM = 1;
  localparam int unsigned CMD_SW_TRIGGER = 2;
  localparam int unsigned CMD_CLEAR_COUNTERS = 3;

  // ---------------------------------------------------------------------------------------------
  // STATUS register bits
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ST_STATE_LSB = 0;  // 1:0 mon_state_e
  localparam int unsigned ST_STARTED_A = 2;
  localparam int unsigned ST_STARTED_B = 3;
  localparam int unsigned ST_ALIGN_LOST = 4;
  localparam int unsigned ST_TRIGGERED = 5;
  localparam int unsigned ST_CAPTURING = 6;
  localparam int unsigned ST_READOUT_BUSY = 7;
  localparam int unsigned ST_LOCKED_A = 8;
  localparam int unsigned ST_LOCKED_B = 9;

  // EDGE_CFG register fields
  localparam int unsigned EDGE_FALLING_A = 0;
  localparam int unsigned EDGE_FALLING_B = 1;
  localparam int unsigned EDGE_OFFSET_A_LSB = 8;
  localparam int unsigned EDGE_OFFSET_B_LSB = 12;

  // ---------------------------------------------------------------------------------------------
  // Register map: byte offsets on AXI4-Lite
  // ---------------------------------------------------------------------------------------------
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_PARAMS = 8'h04;
  localparam logic [7:0] REG_CMD = 8'h08;
  localparam logic [7:0] REG_STATUS = 8'h0C;
  localparam logic [7:0] REG_EVENTS = 8'h10;
  localparam logic [7:0] REG_IRQ_ENABLE = 8'h14;
  // configuration, refused while armed
  localparam logic [7:0] REG_EDGE_CFG = 8'h20;
  localparam logic [7:0] REG_MIN_PERIOD = 8'h24;
  localparam logic [7:0] REG_MAX_PERIOD = 8'h28;
  localparam logic [7:0] REG_DC_MASK = 8'h2C;
  localparam logic [7:0] REG_COND_BASE = 8'h30;  // set k: QMASK +12k, QVALUE +12k+4, DCMASK +12k+8
  localparam logic [7:0] REG_COND_STRIDE = 8'h0C;
  localparam logic [7:0] REG_START_MASK = 8'h60;
  localparam logic [7:0] REG_START_VALUE = 8'h64;
  localparam logic [7:0] REG_TRIG_ENABLE = 8'h68;
  localparam logic [7:0] REG_PRE_TRIG = 8'h6C;
  localparam logic [7:0] REG_POST_LEN = 8'h70;
  // results, read-only
  localparam logic [7:0] REG_DIV_INDEX = 8'h80;
  localparam logic [7:0] REG_DIV_A = 8'h84;
  localparam logic [7:0] REG_DIV_B = 8'h88;
  localparam logic [7:0] REG_DIV_DIFF = 8'h8C;
  localparam logic [7:0] REG_PAIR_COUNT = 8'h90;
  localparam logic [7:0] REG_MISMATCH_COUNT = 8'h94;
  localparam logic [7:0] REG_CYCLES_A = 8'h98;
  localparam logic [7:0] REG_CYCLES_B = 8'h9C;
  localparam logic [7:0] REG_VIOL_COUNT_A = 8'hA0;
  localparam logic [7:0] REG_VIOL_COUNT_B = 8'hA4;
  localparam logic [7:0] REG_SKEW = 8'hA8;  // 7:0 now, 15:8 min, 23:16 max, signed
  localparam logic [7:0] REG_TIMEOUT_A_CYCLES = 8'hAC;
  localparam logic [7:0] REG_TIMEOUT_B_CYCLES = 8'hB0;
  localparam logic [7:0] REG_TRIG_CAUSE = 8'hB4;
  localparam logic [7:0] REG_TRIG_INDEX = 8'hB8;
  localparam logic [7:0] REG_PRE_COUNT = 8'hBC;
  localparam logic [7:0] REG_POST_COUNT = 8'hC0;
  localparam logic [7:0] REG_END_REASON = 8'hC4;

  localparam logic [31:0] ID_VALUE = 32'h4B4D_0100;  // "KM", version 1.0

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ---------------------------------------------------------------------------------------------
  // Configuration bundle from the register file to the datapath (static while armed)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                            falling_a;
    logic                            falling_b;
    logic [OFFSET_W-1:0]             offset_a;
    logic [OFFSET_W-1:0]             offset_b;
    logic [PERIOD_W-1:0]             min_period;
    logic [PERIOD_W-1:0]             max_period;
    logic [DATA_W-1:0]               dc_mask;
    logic [NUM_COND-1:0][DATA_W-1:0] cond_qmask;
    logic [NUM_COND-1:0][DATA_W-1:0] cond_qvalue;
    logic [NUM_COND-1:0][DATA_W-1:0] cond_dcmask;
    logic [DATA_W-1:0]               start_mask;
    logic [DATA_W-1:0]               start_value;
    logic [NUM_CAUSES-1:0]           trig_enable;
    logic [15:0]                     pre_trig;
    logic [POST_LEN_W-1:0]           post_len;
  } cfg_t;

  // ---------------------------------------------------------------------------------------------
  // Status and results bundle from the datapath to the register file (read-only registers)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    mon_state_e            state;
    logic                  started_a;
    logic                  started_b;
    logic                  align_lost;
    logic                  triggered;
    logic                  capturing;
    logic                  readout_busy;
    logic                  locked_a;
    logic                  locked_b;
    logic [NUM_EVENTS-1:0] events;
    logic [COUNT_W-1:0]    div_index;
    logic [DATA_W-1:0]     div_a;
    logic [DATA_W-1:0]     div_b;
    logic [DATA_W-1:0]     div_diff;
    logic [COUNT_W-1:0]    pair_count;
    logic [COUNT_W-1:0]    mismatch_count;
    logic [COUNT_W-1:0]    cycles_a;
    logic [COUNT_W-1:0]    cycles_b;
    logic [VCOUNT_W-1:0]   viol_count_a;
    logic [VCOUNT_W-1:0]   viol_count_b;
    logic [SKEW_W-1:0]     skew_now;
    logic [SKEW_W-1:0]     skew_min;
    logic [SKEW_W-1:0]     skew_max;
    logic [COUNT_W-1:0]    timeout_a_cycles;
    logic [COUNT_W-1:0]    timeout_b_cycles;
    logic [NUM_CAUSES-1:0] trig_cause;
    logic [COUNT_W-1:0]    trig_index;
    logic [15:0]           pre_count;
    logic [POST_LEN_W-1:0] post_count;
    end_reason_e           end_reason;
  } results_t;

endpackage

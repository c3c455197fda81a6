// kestrel_sig shared definitions: widths, gate states, register map, command, status and event bit positions.
// Every unit takes field positions and codes from here; no other file repeats them.
package sig_pkg;

  // ---------------------------------------------------------------------------------------------
  // Fixed widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MAX_CHANNELS = 32;  // largest legal CHANNELS
  localparam int unsigned SIG_W = 16;  // one signature (LFSR) register
  localparam int unsigned OFFSET_W = 4;  // sample offset, signed, -8..+7
  localparam int unsigned DATA_HIST = 8;  // data history flops: up to 8 samples before the clock edge
  localparam int unsigned EDGE_DELAY_MAX = 7;  // control delay for the largest positive offset
  localparam int unsigned MIN_CLOCK_W = 16;  // MIN_CLOCK register and the edge-distance counter
  localparam int unsigned FAST_COUNT_W = 16;  // CLOCK_FAST_COUNT, saturating
  localparam int unsigned GATE_COUNT_W = 32;  // GATE_COUNT, wrapping
  localparam int unsigned SEL_W = 5;  // CHANNEL_SELECT field
  localparam int unsigned REG_W = 32;  // AXI4-Lite data width
  localparam int unsigned MAP_W = 9;  // the register map spans 512 bytes
  localparam int unsigned NUM_CTRL_IN = 4;  // clock, start, stop, qualifier probes

  // Positions of the control probes in the front end's synchronizer and filter vector (data above them).
  localparam int unsigned IN_CLK = 0;
  localparam int unsigned IN_START = 1;
  localparam int unsigned IN_STOP = 2;
  localparam int unsigned IN_QUAL = 3;

  // LFSR x^16 + x^12 + x^9 + x^7 + 1: the state bits XORed with the data bit to form the new bit 0.
  localparam logic [SIG_W-1:0] SIG_FEEDBACK_TAPS = 16'h8940;  // bits 15, 11, 8, 6

  // ---------------------------------------------------------------------------------------------
  // Gate state
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    GATE_IDLE       = 2'd0,
    GATE_WAIT_START = 2'd1,
    GATE_OPEN       = 2'd2,
    GATE_HOLD       = 2'd3
  } gate_state_e;

  // ---------------------------------------------------------------------------------------------
  // Events: bit positions in EVENTS, IRQ_ENABLE and the result unit's event pulses
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned EV_GATE_DONE = 0;
  localparam int unsigned EV_MISMATCH = 1;
  localparam int unsigned EV_UNSTABLE = 2;
  localparam int unsigned EV_GATE_TIMEOUT = 3;
  localparam int unsigned EV_NO_CLOCK = 4;
  localparam int unsigned EV_CLOCK_FAST = 5;
  localparam int unsigned NUM_EVENTS = 6;

  // ---------------------------------------------------------------------------------------------
  // CMD register bits (write-only, always writable)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CMD_RUN_SINGLE = 0;
  localparam int unsigned CMD_RUN_CONT = 1;
  localparam int unsigned CMD_STOP_RUN = 2;
  localparam int unsigned CMD_CLEAR = 3;

  // ---------------------------------------------------------------------------------------------
  // STATUS register bits
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ST_STATE_LSB = 0;  // 1:0 gate_state_e
  localparam int unsigned ST_CONTINUOUS = 2;
  localparam int unsigned ST_RUNNING = 3;
  localparam int unsigned ST_GATE = 4;
  localparam int unsigned ST_PREV_VALID = 5;

  // ---------------------------------------------------------------------------------------------
  // INPUT_CFG register fields
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ICFG_CLK_FALLING = 0;
  localparam int unsigned ICFG_START_FALLING = 1;
  localparam int unsigned ICFG_STOP_FALLING = 2;
  localparam int unsigned ICFG_STOP_FROM_START = 3;
  localparam int unsigned ICFG_QUAL_ENABLE = 4;
  localparam int unsigned ICFG_QUAL_LOW = 5;
  localparam int unsigned ICFG_OFFSET_LSB = 8;  // 11:8 signed sample offset

  // PARAMS register fields
  localparam int unsigned PARAM_CHANNELS_LSB = 0;
  localparam int unsigned PARAM_CHANNELS_W = 6;
  localparam int unsigned PARAM_FILTER_LSB = 8;
  localparam int unsigned PARAM_FILTER_W = 4;
  localparam int unsigned PARAM_GATE_W_LSB = 16;
  localparam int unsigned PARAM_GATE_W_W = 6;

  // ---------------------------------------------------------------------------------------------
  // Register map: byte offsets on AXI4-Lite
  // ---------------------------------------------------------------------------------------------
  localparam logic [MAP_W-1:0] REG_ID = 9'h000;
  localparam logic [MAP_W-1:0] REG_PARAMS = 9'h004;
  localparam logic [MAP_W-1:0] REG_CMD = 9'h008;
  localparam logic [MAP_W-1:0] REG_STATUS = 9'h00C;
  localparam logic [MAP_W-1:0] REG_EVENTS = 9'h010;
  localparam logic [MAP_W-1:0] REG_IRQ_ENABLE = 9'h014;
  localparam logic [MAP_W-1:0] REG_CHANNEL_SELECT = 9'h018;
  // configuration, refused while running
  localparam logic [MAP_W-1:0] REG_INPUT_CFG = 9'h020;
  localparam logic [MAP_W-1:0] REG_MIN_CLOCK = 9'h024;
  localparam logic [MAP_W-1:0] REG_MAX_GATE = 9'h028;
  localparam logic [MAP_W-1:0] REG_CMP_ENABLE = 9'h02C;
  // results, read-only
  localparam logic [MAP_W-1:0] REG_CLK_COUNT = 9'h040;
  localparam logic [MAP_W-1:0] REG_GATE_LEN = 9'h044;
  localparam logic [MAP_W-1:0] REG_MISMATCH_MASK = 9'h048;
  localparam logic [MAP_W-1:0] REG_UNSTABLE_MASK = 9'h04C;
  localparam logic [MAP_W-1:0] REG_GATE_COUNT = 9'h050;
  localparam logic [MAP_W-1:0] REG_CLOCK_FAST_COUNT = 9'h054;
  localparam logic [MAP_W-1:0] REG_SIG_ASCII = 9'h058;
  localparam logic [MAP_W-1:0] REG_SIG_SELECTED = 9'h05C;
  // per-channel arrays, one word per channel: SIG[k] read-only, REF[k] configuration
  localparam logic [MAP_W-1:0] REG_SIG_BASE = 9'h100;
  localparam logic [MAP_W-1:0] REG_REF_BASE = 9'h180;

  localparam logic [REG_W-1:0] ID_VALUE = 32'h5341_0100;  // "SA", version 1.0

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ---------------------------------------------------------------------------------------------
  // Field-service hexadecimal character set: digit values 0..15 shown as 0-9 A C F H P U
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CHAR_W = 8;
  localparam logic [15:0][CHAR_W-1:0] FS_HEX_ASCII = {
    8'h55,  // 15 'U'
    8'h50,  // 14 'P'
    8'h48,  // 13 'H'
    8'h46,  // 12 'F'
    8'h43,  // 11 'C'
    8'h41,  // 10 'A'
    8'h39,
    8'h38,
    8'h37,
    8'h36,
    8'h35,
    8'h34,
    8'h33,
    8'h32,
    8'h31,
    8'h30  // 0 '0'
  };

endpackage

// Derived sizes and field layouts shared by every unit.
// Included inside a module body after NUM_PORTS, NUM_DESTS, NUM_CELLS and NUM_BANKS are declared.

// CLASSES AND PORTS
localparam NUM_CLASSES = 8;
localparam CLASS_W     = 3;
localparam NUM_OUTPUTS = NUM_PORTS + 1;  // uplinks 0..NUM_PORTS-1, packet path last
localparam PKT_OUTPUT  = NUM_PORTS;
localparam PORT_W      = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
localparam OUT_W       = $clog2(NUM_OUTPUTS);

// DESTINATIONS AND VOQS
localparam ROW_W    = $clog2(NUM_DESTS);
localparam DEST_W   = (ROW_W > 6) ? ROW_W : 6;  // tuser destination field
localparam NUM_VOQS = NUM_DESTS * NUM_CLASSES;
localparam VOQ_W    = ROW_W + CLASS_W;          // {row, class}

// CELLS AND BANKS
localparam CELL_W     = $clog2(NUM_CELLS);
localparam BANK_W     = $clog2(NUM_BANKS);
localparam INDEX_W    = CELL_W - BANK_W;        // cell pointer is {bank, index}
localparam BANK_DEPTH = NUM_CELLS / NUM_BANKS;
localparam NUM_PAIRS  = NUM_BANKS / 2;
localparam PAIR_W     = BANK_W - 1;
localparam CNT_W      = CELL_W + 1;             // a count of cells, 0..NUM_CELLS
localparam REF_LANES  = NUM_OUTPUTS + NUM_PORTS;  // refund lanes, one a free source

// FRAMES
localparam MIN_FRAME   = 64;
localparam MAX_FRAME   = 9216;
localparam LEN_W       = 14;                    // frame length in bytes
localparam CELL_BYTES  = 64;
localparam MAX_CELLS   = MAX_FRAME / CELL_BYTES;  // 144
localparam CCNT_W      = 8;                     // cells of one frame, 1..144
localparam CBYTES_W    = 7;                     // bytes in one cell, 1..64

// BUS AND CELL DATA
localparam BEAT_W      = 256;
localparam KEEP_W      = BEAT_W / 8;
localparam CELL_DATA_W = 512;

// TUSER
localparam TUSER_IN_W  = 1 + DEST_W + CLASS_W;           // {error, destination, class}
localparam TUSER_OUT_W = 1 + PORT_W + DEST_W + CLASS_W;  // {error marker, source port, destination, class}

// FRAME DESCRIPTOR {port, length, second cell, first cell}
localparam DESC_FIRST_LSB  = 0;
localparam DESC_SECOND_LSB = CELL_W;
localparam DESC_LEN_LSB    = 2 * CELL_W;
localparam DESC_PORT_LSB   = 2 * CELL_W + LEN_W;
localparam DESC_W          = 2 * CELL_W + LEN_W + PORT_W;

// CELL READ REQUEST METADATA {port, voq, seq, bytes, eop, sop}
localparam SEQ_W           = 4;                 // per-output dispatch sequence number
localparam META_SOP        = 0;
localparam META_EOP        = 1;
localparam META_BYTES_LSB  = 2;
localparam META_SEQ_LSB    = META_BYTES_LSB + CBYTES_W;
localparam META_VOQ_LSB    = META_SEQ_LSB + SEQ_W;
localparam META_PORT_LSB   = META_VOQ_LSB + VOQ_W;
localparam META_W          = META_PORT_LSB + PORT_W;

// READ PATH
localparam ROB_DEPTH  = 16;
localparam ROB_W      = 4;
localparam BUF_RD_LAT = 3;                      // bank read issue to data at the output lane
localparam TRUNC_LAG   = 4;                      // deadline or circuit_down cycle to the last plain beat

// TIME AND SCHEDULE
localparam TIME_W      = 64;
localparam NS_W        = 32;                    // durations, guard and bounds in ns
localparam NUM_SLOTS   = 64;
localparam SLOT_W      = 6;
localparam TPB_FRAC    = 16;                    // time per byte is in units of 2^-16 ns
localparam STAMP_SHIFT = 6;                     // VOQ service stamps count 64 ns
localparam STAMP_W     = 24;
localparam HB_MARGIN_NS = 32;                    // handback lead beyond HANDBACK_NS, timebase to start permission
localparam SCHED_COPY_CYCLES = 80;                // boundary cycle to the end of the schedule copy

// CONFIGURATION FIELDS
localparam THR_W     = 16;                      // thresholds and headroom in cells
localparam QUANTA_W  = 16;
localparam QUANTUM_W = 16;                      // WDRR quantum in bytes
localparam PRIO_W    = 3;
localparam ALPHA_W   = 4;
localparam SCHED_ENTRY_W = 1 + DEST_W;          // {valid, destination} per uplink per slot
localparam SLOT_ENTRY_W  = NS_W + NUM_PORTS * SCHED_ENTRY_W;

// THRESHOLD TABLE BUS
// class c at [c*THR_CLASS_W +: THR_CLASS_W] = {headroom, alpha, xon, xoff, lossless}
localparam THR_LOSSLESS_LSB = 0;
localparam THR_XOFF_LSB     = 1;
localparam THR_XON_LSB      = THR_XOFF_LSB + THR_W;
localparam THR_ALPHA_LSB    = THR_XON_LSB + THR_W;
localparam THR_HEADROOM_LSB = THR_ALPHA_LSB + ALPHA_W;
localparam THR_CLASS_W      = THR_HEADROOM_LSB + THR_W;
localparam THR_FLOOR_LSB    = NUM_CLASSES * THR_CLASS_W;
localparam THR_MIN_LSB      = THR_FLOOR_LSB + THR_W;
localparam THR_BUS_W        = THR_MIN_LSB + THR_W;

// DISCARD REASONS, bit order of the per-port drop event vector
localparam DROP_ERROR     = 0;
localparam DROP_RUNT      = 1;
localparam DROP_OVERSIZE  = 2;
localparam DROP_DEST      = 3;
localparam DROP_LOSSY_SOP = 4;
localparam DROP_LOSSY_MID = 5;
localparam DROP_HEADROOM  = 6;
localparam DROP_NOBUF     = 7;
localparam NUM_DROPS      = 8;

// RESET VALUES THAT DEPEND ON THE BUILD
// Headroom reserves at most half the buffer for two lossless classes.
localparam RST_HEADROOM_CAP = NUM_CELLS / (4 * NUM_PORTS);
localparam RST_HEADROOM = (RST_HEADROOM_CAP < 480) ? RST_HEADROOM_CAP : 480;
localparam RST_XOFF_THR = NUM_CELLS / 32;
localparam RST_XON_THR  = (NUM_CELLS / 32) * 3 / 4;
localparam RST_MIN_SHARED = NUM_CELLS / 32;
localparam RST_FLOOR      = NUM_CELLS / 128;
// The lossy floor spreads the reset headroom of two lossless classes over the banks.
localparam RST_LOSSY_FLOOR = 2 * NUM_PORTS * RST_HEADROOM / NUM_BANKS;

// DISPATCH
localparam DISP_MAX = 12;                       // frames per output dispatched and not yet retired

// every including module uses a subset of these names
/* verilator lint_off UNUSEDPARAM */
// modulation formats
localparam [1:0] FMT_QPSK = 2'd0;
localparam [1:0] FMT_QAM16 = 2'd1;
localparam [1:0] FMT_QAM64 = 2'd2;

// symbol tags from the frame synchronizer
localparam [1:0] TAG_PAYLOAD = 2'd0;
localparam [1:0] TAG_PILOT = 2'd1;
localparam [1:0] TAG_TRAIN = 2'd2;

// equalizer error source
localparam [1:0] EA_MODE_HOLD = 2'd0;
localparam [1:0] EA_MODE_CMA = 2'd1;
localparam [1:0] EA_MODE_RDE = 2'd2;
localparam [1:0] EA_MODE_DD = 2'd3;

// acquisition sequencer states
localparam [3:0] SEQ_IDLE = 4'd0;
localparam [3:0] SEQ_WAIT_CFG = 4'd1;
localparam [3:0] SEQ_CD_POS = 4'd2;
localparam [3:0] SEQ_CD_NEG = 4'd3;
localparam [3:0] SEQ_TIMING = 4'd4;
localparam [3:0] SEQ_CMA = 4'd5;
localparam [3:0] SEQ_FRAME = 4'd6;
localparam [3:0] SEQ_FREQ = 4'd7;
localparam [3:0] SEQ_PHASE = 4'd8;
localparam [3:0] SEQ_SWITCH = 4'd9;
localparam [3:0] SEQ_TRACK = 4'd10;

// interrupt causes, bit positions of IRQ_STATUS
localparam integer CAUSE_LOCK = 0;
localparam integer CAUSE_LOSS = 1;
localparam integer CAUSE_TIMEOUT = 2;
localparam integer CAUSE_UNDERRUN = 3;
localparam integer CAUSE_COMMIT = 4;
localparam integer CAUSE_SLIP = 5;
localparam integer CAUSE_SINGULAR = 6;
localparam integer CAUSE_FARROW_SAT = 7;
localparam integer CAUSE_SAT = 8;
localparam integer CAUSE_CD_NEG = 9;
localparam integer CAUSE_CENTER = 10;
localparam integer NUM_CAUSES = 11;
/* verilator lint_on UNUSEDPARAM */

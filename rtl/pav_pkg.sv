// -----------------------------------------------------------------------------
// pav_pkg.sv
// Shared types, widths and enumerations
// -----------------------------------------------------------------------------

package pav_pkg;

  // Constants are shared by all units, and not every build reads every one
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int ADDR_W = 32;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam int PIC_DIM_W = 12;  // picture width or height in samples, up to 2048
  localparam int STRIDE_W = 16;
  localparam int MB_X_W = 7;  // up to 128 macroblock columns
  localparam int MB_Y_W = 7;  // up to 128 macroblock rows
  localparam int REFRESH_LIMIT_W = 8;  // integer vx limit of the column refresh, -7 to 64
  localparam int MB_INDEX_W = 14;
  localparam int FRAME_NUM_W = 4;  // log2_max_frame_num = 4
  localparam int IDR_ID_W = 16;
  localparam int QP_W = 6;
  localparam int QP_DELTA_W = 7;
  localparam int CQP_OFFSET_W = 5;  // chroma_qp_index_offset, -12..12
  localparam int DBK_OFFSET_W = 4;  // alpha and beta offset div2, -6..6
  localparam int MV_W = 12;  // quarter-sample vector component
  localparam int MVD_W = 13;
  localparam int SAD_W = 16;
  localparam int COST_W = 25;
  localparam int LEVEL_W = 16;
  localparam int BYTE_COUNT_W = 32;
  localparam int BITS_W = 32;

  localparam int MB_SIZE = 16;
  localparam int MB_LUMA_BYTES = 256;
  localparam int MB_BYTES = 384;
  localparam int ROW_BYTES = 16;  // one macroblock row of luma or interleaved chroma
  localparam int ROW_W = ROW_BYTES * 8;
  localparam int MB_ROWS = 24;  // 16 luma rows then 8 interleaved CbCr rows
  localparam int MB_ROW_INDEX_W = 5;

  localparam int PARTITIONS = 9;  // 16x16, 16x8 top and bottom, 8x16 left and right, four 8x8
  localparam int PART_INDEX_W = 4;
  localparam int PART_TYPES = 4;
  localparam int BLOCKS_4X4 = 16;

  // Window read ports return 32 consecutive samples from any start column
  localparam int WIN_READ_BYTES = 32;
  localparam int WIN_READ_W = WIN_READ_BYTES * 8;
  localparam int WIN_COORD_W = 14;
  localparam int DEC_READ_BYTES = 16;
  localparam int DEC_READ_W = DEC_READ_BYTES * 8;

  // Source macroblock buffer, indexed by macroblock index modulo SRC_SLOTS
  localparam int SRC_SLOTS = 8;
  localparam int SRC_SLOT_W = 3;

  // Syntax buffer between S3 and the entropy coder
  localparam int SYNTAX_SLOTS = 3;
  localparam int SYNTAX_SLOT_W = 2;
  localparam int SYNTAX_WORDS = 27;
  localparam int SYNTAX_WORD_INDEX_W = 6;
  localparam int SYNTAX_WORD_W = BLOCKS_4X4 * LEVEL_W;

  // Syntax buffer word index
  localparam int SYN_LUMA_DC = 0;
  localparam int SYN_LUMA_AC0 = 1;
  localparam int SYN_CB_DC = 17;
  localparam int SYN_CR_DC = 18;
  localparam int SYN_CB_AC0 = 19;
  localparam int SYN_CR_AC0 = 23;
  localparam int SYN_PCM0 = 32;  // PCM samples of a flagged CABAC macroblock, 24 words

  // Job and status queues
  localparam int JOB_DEPTH = 4;
  localparam int STATUS_DEPTH = 4;

  // Limits
  localparam int MB_QP_DELAY = 8;  // macroblock QP from bits up to n - MB_QP_DELAY
  localparam int IPCM_LIMIT_RESET = 3200;
  localparam int IPCM_LIMIT_CABAC_CAP = 3200;
  localparam int LEVEL_CLIP_CAVLC = 2063;

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // Read clients, also their ARID
  localparam int RD_CLIENTS = 4;
  localparam int RD_WIN_LUMA = 0;
  localparam int RD_WIN_CHROMA = 1;
  localparam int RD_SRC_LUMA = 2;
  localparam int RD_SRC_CHROMA = 3;

  // Write clients, also their AWID
  localparam int WR_CLIENTS = 2;
  localparam int WR_RECON = 0;
  localparam int WR_BITSTREAM = 1;

  localparam int MAX_READS_OUTSTANDING = 16;
  localparam int BURST_BOUNDARY_BYTES = 64;

  typedef enum logic [1:0] {
    ERR_CHAN_NONE  = 2'd0,
    ERR_CHAN_READ  = 2'd1,
    ERR_CHAN_WRITE = 2'd2
  } err_channel_e;

  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    err_channel_e        channel;
    logic [AXI_ID_W-1:0] id;
    axi_resp_e           resp;
  } axi_error_t;

  // ---------------------------------------------------------------------------
  // Configuration and job record
  // ---------------------------------------------------------------------------

  typedef enum logic {
    ENTROPY_CAVLC = 1'b0,
    ENTROPY_CABAC = 1'b1
  } entropy_mode_e;

  typedef enum logic [1:0] {
    RC_FIXED_QP = 2'd0,
    RC_CBR      = 2'd1,
    RC_VBR      = 2'd2
  } rc_mode_e;

  typedef enum logic [1:0] {
    FRAME_IDR = 2'd0,
    FRAME_I   = 2'd1,
    FRAME_P   = 2'd2
  } frame_type_e;

  // Sequence and coding configuration, captured at job push
  typedef struct packed {
    logic [PIC_DIM_W-1:0]    width;
    logic [PIC_DIM_W-1:0]    height;
    entropy_mode_e           entropy_mode;
    logic [1:0]              deblock_idc;
    logic [DBK_OFFSET_W-1:0] alpha_offset_div2;
    logic [DBK_OFFSET_W-1:0] beta_offset_div2;
    logic [CQP_OFFSET_W-1:0] chroma_qp_offset;
    logic [QP_W-1:0]         qp_i;
    logic [QP_W-1:0]         qp_p;
    logic [QP_W-1:0]         qp_min;
    logic [QP_W-1:0]         qp_max;
    logic [15:0]             idr_period;
    rc_mode_e                rc_mode;
    logic [31:0]             rc_bitrate;
    logic [31:0]             rc_cpb_size;
    logic [7:0]              rc_frame_rate;
    logic [3:0]              mb_qp_bound;
    logic                    refresh_enable;
    logic [SAD_W-1:0]        skip_threshold;
    logic [SAD_W-1:0]        skip_threshold_chroma;
    logic [SAD_W-1:0]        exit_threshold;
    logic [15:0]             ipcm_limit;
  } coding_cfg_t;

  // Per-frame buffers, captured at job push
  typedef struct packed {
    logic [ADDR_W-1:0]   src_luma;
    logic [ADDR_W-1:0]   src_chroma;
    logic [STRIDE_W-1:0] src_stride;
    logic [ADDR_W-1:0]   ref_luma;
    logic [ADDR_W-1:0]   ref_chroma;
    logic [ADDR_W-1:0]   rec_luma;
    logic [ADDR_W-1:0]   rec_chroma;
    logic [STRIDE_W-1:0] pic_stride;
    logic                force_idr;
  } frame_buffers_t;

  typedef struct packed {
    coding_cfg_t    coding;
    frame_buffers_t buffers;
  } job_t;

  // Active frame, as broadcast by job control at frame start
  typedef struct packed {
    coding_cfg_t            coding;
    frame_buffers_t         buffers;
    frame_type_e            frame_type;
    logic [FRAME_NUM_W-1:0] frame_num;
    logic [IDR_ID_W-1:0]    idr_pic_id;
    logic [QP_W-1:0]        frame_qp;
    logic                   send_parameter_sets;
    logic [MB_X_W:0]        width_mbs;
    logic [MB_Y_W:0]        height_mbs;
  } frame_cfg_t;

  // Status record, one per job
  typedef struct packed {
    frame_type_e             frame_type;
    logic [FRAME_NUM_W-1:0]  frame_num;
    logic [QP_W-1:0]         frame_qp;
    logic                    axi_error;
    logic                    ring_stalled;
    logic                    aborted;
    logic [ADDR_W-1:0]       start_offset;
    logic [BYTE_COUNT_W-1:0] byte_count;
  } status_t;

  // ---------------------------------------------------------------------------
  // Macroblock position and vectors
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [MB_X_W-1:0]     x;
    logic [MB_Y_W-1:0]     y;
    logic [MB_INDEX_W-1:0] index;
    logic                  first_in_row;
    logic                  last_in_row;
    logic                  last_in_frame;
  } mb_pos_t;

  typedef struct packed {
    logic signed [MV_W-1:0] x;
    logic signed [MV_W-1:0] y;
  } mv_t;

  typedef struct packed {
    logic signed [MVD_W-1:0] x;
    logic signed [MVD_W-1:0] y;
  } mvd_t;

  // Neighbour of clause 8.4.1.3; the vector is zero unless ref0 is set
  typedef struct packed {
    logic available;
    logic ref0;
    mv_t  mv;
  } motion_nbr_t;

  // ---------------------------------------------------------------------------
  // Macroblock types
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    MB_P_SKIP  = 4'd0,
    MB_P_16X16 = 4'd1,
    MB_P_16X8  = 4'd2,
    MB_P_8X16  = 4'd3,
    MB_P_8X8   = 4'd4,
    MB_I_16X16 = 4'd5,
    MB_I_4X4   = 4'd6,
    MB_I_PCM   = 4'd7
  } mb_type_e;

  typedef enum logic [1:0] {
    I16_VERTICAL   = 2'd0,
    I16_HORIZONTAL = 2'd1,
    I16_DC         = 2'd2,
    I16_PLANE      = 2'd3
  } intra16_mode_e;

  typedef enum logic [1:0] {
    CHROMA_DC         = 2'd0,
    CHROMA_HORIZONTAL = 2'd1,
    CHROMA_VERTICAL   = 2'd2,
    CHROMA_PLANE      = 2'd3
  } chroma_mode_e;

  // ---------------------------------------------------------------------------
  // Stage hand-off records
  // ---------------------------------------------------------------------------

  // S1 to S2: integer search result, partition order as PARTITIONS
  typedef struct packed {
    logic                             early_skip;
    logic                             force_intra;          // refresh column
    logic                             forced;               // bit limit of the frame is near
    logic                             restricted;           // left of the refresh column
    logic [REFRESH_LIMIT_W-1:0]       limit_x;              // largest integer vx, signed
    mv_t                              skip_vector;
    mv_t                              estimated_predictor;
    motion_nbr_t                      top_neighbour;        // B of the estimated predictor
    motion_nbr_t                      corner_neighbour;     // C, or D in its place
    logic [QP_W-1:0]                  qp;
    mv_t [PARTITIONS-1:0]             vectors;
    logic [PARTITIONS-1:0][SAD_W-1:0] sads;
  } ime_result_t;

  // S2 to S3: fractional search result
  typedef struct packed {
    mv_t [PARTITIONS-1:0]              vectors;
    logic [PART_TYPES-1:0][COST_W-1:0] costs;
  } fme_result_t;

  // S2 to S3: intra search result (4x4 fields are reserved for intra 4x4)
  typedef struct packed {
    intra16_mode_e              intra16_mode;
    logic [COST_W-1:0]          intra16_cost;
    chroma_mode_e               chroma_mode;
    logic [COST_W-1:0]          chroma_cost;
    logic [BLOCKS_4X4-1:0][3:0] intra4_modes;
    logic [COST_W-1:0]          intra4_cost;
  } intra_result_t;

  // S3 decision, from mode decision to motion compensation and transform
  typedef struct packed {
    mb_type_e                   mb_type;
    mv_t [3:0]                  vectors;       // one per 8x8 quadrant, raster order
    mvd_t [3:0]                 mvds;          // partitions in coding order, zero past the last
    logic                       skip_allowed;  // P_L0_16x16 or P_Skip at the exact P_Skip vector
    intra16_mode_e              intra16_mode;
    chroma_mode_e               chroma_mode;
    logic [BLOCKS_4X4-1:0][3:0] intra4_modes;
    logic [QP_W-1:0]            qp;
    logic                       intra;
    logic                       forced_intra16;  // every level 0, mb_qp_delta 0, never I_PCM
    logic                       pcm_check;       // CABAC bound over the limit, verdict follows
    logic [15:0]                pcm_bound;
  } mb_decision_t;

  // S3 to entropy coder: macroblock header record
  typedef struct packed {
    mb_pos_t                      pos;
    mb_type_e                     mb_type;
    intra16_mode_e                intra16_mode;
    chroma_mode_e                 chroma_mode;
    logic [3:0]                   cbp_luma;
    logic [1:0]                   cbp_chroma;
    logic                         luma_dc_coded;
    logic signed [QP_DELTA_W-1:0] qp_delta;
    logic                         qp_delta_present;
    mvd_t [3:0]                   mvds;               // coding order of the partitions
    logic [BLOCKS_4X4-1:0]        prev_intra4_flags;
    logic [BLOCKS_4X4-1:0][2:0]   rem_intra4_modes;
    logic [QP_W-1:0]              qp;
    logic                         pcm_check;          // code with a checkpoint, give a verdict
    logic [15:0]                  pcm_bound;          // CABAC bound, 0 unless pcm_check
  } mb_syntax_t;

  // S3 to deblocking: side information per macroblock
  typedef struct packed {
    mb_pos_t               pos;
    logic                  intra;
    logic                  pcm;
    logic                  pcm_check;  // the verdict decides between this record and I_PCM
    logic [QP_W-1:0]       qp;
    logic [BLOCKS_4X4-1:0] nonzero;    // luma 4x4 blocks in raster order
    mv_t [BLOCKS_4X4-1:0]  vectors;    // luma 4x4 blocks in raster order
  } dbk_info_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage

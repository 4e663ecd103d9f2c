// Message formats, slice hash and data protection code shared by the Mackerel bridge and home.
package mkc_fabric_pkg;

  // FIXED WIDTHS
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned CHUNKS = 8;  // 64-bit SECDED chunks per line
  localparam int unsigned CHECK_W = 8;  // check bits per chunk
  localparam int unsigned TAG_W = 8;  // requester tag on the fabric
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned MAX_SLICES = 8;
  localparam int unsigned HN_ID_W = 9;  // home tracker named by a snoop, any configuration

  typedef logic [LINE_ADDR_W-1:0] mkc_line_addr_t;
  typedef logic [TAG_W-1:0] mkc_tag_t;
  typedef logic [SLICE_W-1:0] mkc_slice_t;
  typedef logic [HN_ID_W-1:0] mkc_hn_id_t;

  // I/O PORT MESSAGES
  // The bridge numbers its write tags first and its read tags after them.
  typedef enum logic [2:0] {
    FAB_RD_SNAPSHOT  = 3'd0,
    FAB_RD_NOSNOOP   = 3'd1,
    FAB_WR_FULL      = 3'd2,
    FAB_WR_PARTIAL   = 3'd3,
    FAB_WR_NOSNOOP   = 3'd4
  } mkc_fab_op_e;

  typedef enum logic [1:0] {
    FAB_OK          = 2'd0,
    FAB_DATA_ERR    = 2'd1,
    FAB_NONDATA_ERR = 2'd2
  } mkc_fab_status_e;

  typedef enum logic {
    FAB_DBGRANT      = 1'b0,
    FAB_CREDIT_GRANT = 1'b1
  } mkc_fab_rxreq_e;

  typedef enum logic {
    FAB_COMPLETION = 1'b0,
    FAB_RETRY      = 1'b1
  } mkc_fab_rxrsp_e;

  // bridge to home, request lanes
  typedef struct packed {
    mkc_fab_op_e    opcode;
    logic           relaxed;
    logic           reserved;   // resend on a credit the home reserved
    mkc_slice_t     slice;
    mkc_tag_t       tag;
    mkc_line_addr_t line_addr;
  } mkc_fab_req_t;

  // bridge to home, response channel
  typedef struct packed {
    logic       commit;         // 1 commit, 0 abort
    mkc_slice_t slice;
    mkc_tag_t   tag;
  } mkc_fab_ack_t;

  // bridge to home, data channel header; data, byte mask and poison ride beside it
  typedef struct packed {
    mkc_slice_t slice;
    mkc_tag_t   tag;
    logic       beat;           // row of the line, always 0 at 512 bits
    logic       last;
  } mkc_fab_wdat_t;

  // home to bridge, request channel
  typedef struct packed {
    mkc_fab_rxreq_e kind;
    mkc_slice_t     slice;
    mkc_tag_t       tag;        // unused by a credit grant
  } mkc_fab_rxreq_t;

  // home to bridge, response channel
  typedef struct packed {
    mkc_fab_rxrsp_e  kind;
    mkc_fab_status_e status;    // unused by a retry
    mkc_slice_t      slice;
    mkc_tag_t        tag;
  } mkc_fab_rxrsp_t;

  // home to bridge, data channel header; data and poison ride beside it
  typedef struct packed {
    mkc_fab_status_e status;
    mkc_tag_t        tag;
    logic            beat;
  } mkc_fab_rdat_t;

  // SLICE HASH
  // XOR fold of the line address into three bits, then the low bits select the slice.
  function automatic mkc_slice_t mkc_slice_hash(mkc_line_addr_t line_addr, int unsigned num_slices);
    mkc_slice_t fold;
    fold = '0;
    for (int unsigned i = 0; i < LINE_ADDR_W; i += SLICE_W) begin
      fold ^= mkc_slice_t'(line_addr >> i);
    end
    return fold & mkc_slice_t'(num_slices - 1);
  endfunction

  // CACHING PORT MESSAGES
  typedef enum logic [2:0] {
    CHI_READ_SHARED  = 3'd0,
    CHI_READ_UNIQUE  = 3'd1,
    CHI_CLEAN_UNIQUE = 3'd2,
    CHI_WRITE_BACK   = 3'd3,
    CHI_EVICT        = 3'd4
  } mkc_chi_op_e;

  typedef enum logic {
    CHI_SNOOP_RESP = 1'b0,
    CHI_COMP_ACK   = 1'b1
  } mkc_chi_txrsp_e;

  typedef enum logic {
    CHI_SNOOP_DATA = 1'b0,
    CHI_WB_DATA    = 1'b1
  } mkc_chi_txdat_e;

  typedef enum logic [2:0] {
    CHI_SNP_SHARED   = 3'd0,
    CHI_SNP_UNIQUE   = 3'd1,
    CHI_SNP_ONCE     = 3'd2,
    CHI_DBGRANT      = 3'd3,
    CHI_CREDIT_GRANT = 3'd4
  } mkc_chi_rxreq_e;

  typedef enum logic [1:0] {
    CHI_STATE_S  = 2'd0,
    CHI_STATE_UC = 2'd1,
    CHI_STATE_UD = 2'd2
  } mkc_chi_state_e;

  // agent to home, request channel
  typedef struct packed {
    mkc_chi_op_e    opcode;
    logic           reserved;   // resend on a credit the home reserved
    mkc_slice_t     slice;
    mkc_tag_t       tag;
    mkc_line_addr_t line_addr;
  } mkc_chi_req_t;

  // agent to home, response channel; a snoop response names the home tracker, an
  // acknowledge names the agent's tag in the low bits of id
  typedef struct packed {
    mkc_chi_txrsp_e kind;
    logic           shared;     // snoop response: the agent keeps S, else it is left I
    logic           data;       // snoop response: snoop data follows
    mkc_slice_t     slice;
    mkc_hn_id_t     id;
  } mkc_chi_rsp_t;

  // agent to home, data channel header; data and poison ride beside it
  typedef struct packed {
    mkc_chi_txdat_e kind;
    mkc_slice_t     slice;
    mkc_hn_id_t     id;         // home tracker for snoop data, agent tag for WriteBack data
    logic           beat;
    logic           last;
  } mkc_chi_wdat_t;

  // home to agent, request channel; a snoop names the home tracker and its line, a grant
  // names the agent's tag in the low bits of id
  typedef struct packed {
    mkc_chi_rxreq_e kind;
    mkc_slice_t     slice;
    mkc_hn_id_t     id;
    mkc_line_addr_t line_addr;  // snoops only
  } mkc_chi_rxreq_t;

  // home to agent, response channel; the same layout as the I/O port's
  typedef mkc_fab_rxrsp_t mkc_chi_rxrsp_t;

  // home to agent, data channel header; data and poison ride beside it
  typedef struct packed {
    mkc_fab_status_e status;
    mkc_chi_state_e  state;     // granted state of the line
    mkc_slice_t      slice;
    mkc_tag_t        tag;
    logic            beat;
  } mkc_chi_rdat_t;

  // SECDED CODE
  // Data bit j of a 64-bit chunk sits at the j-th Hamming position that is not a power of
  // two; check bit k covers every data bit whose position has bit k set.
  typedef logic [6:0] mkc_secded_position_t;

  function automatic mkc_secded_position_t mkc_secded_position(int unsigned bit_index);
    int unsigned skipped;
    skipped = 0;
    for (int unsigned k = 0; k < 7; k++) begin
      if ((1 << k) <= bit_index + 1 + skipped) begin
        skipped++;
      end
    end
    return mkc_secded_position_t'(bit_index + 1 + skipped);
  endfunction

  function automatic logic [6:0][63:0] mkc_secded_masks();
    logic [6:0][63:0] masks;
    masks = '0;
    for (int unsigned j = 0; j < 64; j++) begin
      for (int unsigned k = 0; k < 7; k++) begin
        masks[k][j] = mkc_secded_position(j) [k];
      end
    end
    return masks;
  endfunction

  localparam logic [6:0][63:0] SECDED_MASKS = mkc_secded_masks();

endpackage

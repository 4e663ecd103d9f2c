// Compare stage of the request pipeline: hit, free way, victim, correction and snoop targets.
module mkc_hn_sf_compare
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS = 4,
  parameter int unsigned SF_SETS       = 1024,
  parameter int unsigned SF_WAYS       = 8,
  localparam int unsigned SET_BITS     = $clog2(SF_SETS),
  localparam int unsigned WAY_IDX_W    = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1,
  localparam int unsigned FLIGHTS      = 3   // hazard, read and correct stage items
) (
  // LOOKUP
  input  mkc_line_addr_t        m_line,
  input  mkc_hn_op_e            m_op,
  input  mkc_hn_port_t          m_port,
  input  mkc_hn_sf_entry_t      m_entry [SF_WAYS],  // corrected and merged
  input  logic [SF_WAYS-1:0]    m_single,
  input  logic [SF_WAYS-1:0]    m_double,
  input  logic [WAY_IDX_W-1:0]  m_pointer,
  input  logic [SF_WAYS-1:0]    m_exclude,          // held, recorded or written since the merge
  input  logic [FLIGHTS-1:0]    flight_valid,
  input  mkc_line_addr_t        flight_line [FLIGHTS],

  // RESULT
  output mkc_hn_pl_match_t      match,
  output mkc_hn_sf_entry_t      hit_entry,
  output logic                  allocate,
  output mkc_hn_sf_entry_t      victim_entry,
  output mkc_line_addr_t        victim_line,
  output logic                  next_found,         // the candidate after the victim
  output mkc_hn_way_t           next_way,
  output mkc_hn_sf_entry_t      next_entry,
  output mkc_line_addr_t        next_line,
  output logic                  snoop_valid,
  output mkc_chi_rxreq_e        snoop_kind,
  output mkc_hn_presence_t      snoop_targets,
  output logic                  snoop_exclusive,
  output mkc_hn_way_t           correct_way,
  output mkc_hn_sf_entry_t      correct_entry
);

  localparam int unsigned STORED_TAG_W = LINE_ADDR_W - SET_BITS;
  localparam mkc_hn_presence_t CPU_PORT_MASK = mkc_hn_presence_t'((1 << NUM_CPU_PORTS) - 1);

  typedef logic [SF_WAYS-1:0] way_mask_t;

  logic [STORED_TAG_W-1:0] line_tag;
  logic [SET_BITS-1:0]     line_set;
  way_mask_t               valid;
  way_mask_t               hit;
  way_mask_t               in_flight;
  way_mask_t               free;
  way_mask_t               candidate;
  way_mask_t               upper;
  way_mask_t               upper_onehot;
  way_mask_t               candidate_onehot;
  way_mask_t               victim_onehot;
  way_mask_t               second;
  way_mask_t               second_upper;
  way_mask_t               correctable;
  logic                    hit_found;
  logic                    free_found;
  logic                    upper_found;
  logic                    candidate_found;
  logic                    second_upper_found;
  logic                    correct_found;
  logic [WAY_IDX_W-1:0]    hit_index;
  logic [WAY_IDX_W-1:0]    free_index;
  logic [WAY_IDX_W-1:0]    upper_index;
  logic [WAY_IDX_W-1:0]    candidate_index;
  logic [WAY_IDX_W-1:0]    victim_index;
  logic [WAY_IDX_W-1:0]    second_upper_index;
  logic [WAY_IDX_W-1:0]    second_index;
  logic [WAY_IDX_W-1:0]    next_index;
  logic [WAY_IDX_W-1:0]    correct_index;
  mkc_hn_presence_t        requester;
  mkc_hn_presence_t        others;

  assign line_tag = m_line[LINE_ADDR_W-1:SET_BITS];
  assign line_set = m_line[SET_BITS-1:0];

  // WAYS
  // A way whose line is still on its way through the earlier stages has a transaction, even
  // though no record names it yet.
  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      valid[w]     = m_entry[w].valid;
      hit[w]       = m_entry[w].valid & (m_entry[w].tag[STORED_TAG_W-1:0] == line_tag);
      in_flight[w] = 1'b0;
      for (int unsigned f = 0; f < FLIGHTS; f++) begin
        in_flight[w] |= flight_valid[f] & (flight_line[f][SET_BITS-1:0] == line_set)
                      & (flight_line[f][LINE_ADDR_W-1:SET_BITS]
                         == m_entry[w].tag[STORED_TAG_W-1:0]);
      end
    end
  end

  assign free        = ~valid & ~m_exclude;
  assign candidate   = valid & ~m_exclude & ~in_flight;
  assign correctable = m_single & ~m_exclude;

  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      upper[w] = candidate[w] & (WAY_IDX_W'(w) >= m_pointer);
    end
  end

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_hit (
    .req_i    (hit),
    .valid_o  (hit_found),
    .onehot_o (),
    .index_o  (hit_index)
  );

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_free (
    .req_i    (free),
    .valid_o  (free_found),
    .onehot_o (),
    .index_o  (free_index)
  );

  // The victim is the first candidate at or after the set's pointer, wrapping around.
  mkc_find_first #(
    .N(SF_WAYS)
  ) u_upper (
    .req_i    (upper),
    .valid_o  (upper_found),
    .onehot_o (upper_onehot),
    .index_o  (upper_index)
  );

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_candidate (
    .req_i    (candidate),
    .valid_o  (candidate_found),
    .onehot_o (candidate_onehot),
    .index_o  (candidate_index)
  );

  assign victim_index  = upper_found ? upper_index : candidate_index;
  assign victim_onehot = upper_found ? upper_onehot : candidate_onehot;

  // NEXT CANDIDATE
  // Decide falls back to it when a request enters the hazard stage on the victim line.
  assign second       = candidate & ~victim_onehot;
  assign second_upper = upper & ~victim_onehot;

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_second_upper (
    .req_i    (second_upper),
    .valid_o  (second_upper_found),
    .onehot_o (),
    .index_o  (second_upper_index)
  );

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_second (
    .req_i    (second),
    .valid_o  (next_found),
    .onehot_o (),
    .index_o  (second_index)
  );

  assign next_index = second_upper_found ? second_upper_index : second_index;

  mkc_find_first #(
    .N(SF_WAYS)
  ) u_correct (
    .req_i    (correctable),
    .valid_o  (correct_found),
    .onehot_o (),
    .index_o  (correct_index)
  );

  assign match = '{
      hit: hit_found,
      hit_way: mkc_hn_way_t'(hit_index),
      free_found: free_found,
      free_way: mkc_hn_way_t'(free_index),
      victim_found: candidate_found,
      victim_way: mkc_hn_way_t'(victim_index),
      corrected: correct_found,
      uncorrectable: |m_double
  };

  assign hit_entry     = m_entry[hit_index];
  assign victim_entry  = m_entry[victim_index];
  assign victim_line   = {victim_entry.tag[STORED_TAG_W-1:0], line_set};
  assign next_way      = mkc_hn_way_t'(next_index);
  assign next_entry    = m_entry[next_index];
  assign next_line     = {next_entry.tag[STORED_TAG_W-1:0], line_set};
  assign correct_way   = mkc_hn_way_t'(correct_index);
  assign correct_entry = m_entry[correct_index];

  // ALLOCATION
  always_comb begin
    case (m_op)
      HN_OP_READ_SHARED, HN_OP_READ_UNIQUE, HN_OP_CLEAN_UNIQUE: allocate = ~hit_found;
      default:                                                  allocate = 1'b0;
    endcase
  end

  // SNOOPS OF A HIT
  // The requester is never snooped for its own request.
  always_comb begin
    requester = '0;
    if (m_port < mkc_hn_port_t'(NUM_CPU_PORTS)) begin
      requester[m_port[2:0]] = 1'b1;
    end
  end

  assign others = hit_entry.presence & ~requester & CPU_PORT_MASK;

  always_comb begin
    snoop_valid     = 1'b0;
    snoop_kind      = CHI_SNP_UNIQUE;
    snoop_targets   = others;
    snoop_exclusive = hit_entry.exclusive;
    if (hit_found && others != '0) begin
      case (m_op)
        HN_OP_READ_SHARED: begin
          snoop_valid = hit_entry.exclusive;
          snoop_kind  = CHI_SNP_SHARED;
        end
        HN_OP_RD_SNAPSHOT: begin
          snoop_valid = hit_entry.exclusive;
          snoop_kind  = CHI_SNP_ONCE;
        end
        HN_OP_READ_UNIQUE, HN_OP_CLEAN_UNIQUE, HN_OP_WR_FULL, HN_OP_WR_PARTIAL: begin
          snoop_valid = 1'b1;
        end
        default: begin
          snoop_valid = 1'b0;
        end
      endcase
    end
  end

endmodule

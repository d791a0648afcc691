// -----------------------------------------------------------------------------
// pav_skip_if.sv
// Speculative skip vector from mode decision to S1
// -----------------------------------------------------------------------------

// Mode decision answers a request for macroblock mb with the speculative
// skip vector and the estimated predictor, formed from the left macroblock's
// 16x16 integer result and the final top neighbours. It also returns the top
// neighbours B and C (or D) themselves, which S1 passes on for the predictor
// of S2.
interface pav_skip_if;
  import pav_pkg::*;

  logic        req_valid;
  mb_pos_t     req_mb;
  mv_t         left_estimate;  // the left macroblock's 16x16 integer result
  logic        resp_valid;
  mv_t         skip_vector;
  mv_t         estimated_predictor;
  motion_nbr_t top_neighbour;
  motion_nbr_t corner_neighbour;

  modport ime(
      output req_valid,
      output req_mb,
      output left_estimate,
      input resp_valid,
      input skip_vector,
      input estimated_predictor,
      input top_neighbour,
      input corner_neighbour
  );
  modport md(
      input req_valid,
      input req_mb,
      input left_estimate,
      output resp_valid,
      output skip_vector,
      output estimated_predictor,
      output top_neighbour,
      output corner_neighbour
  );
endinterface

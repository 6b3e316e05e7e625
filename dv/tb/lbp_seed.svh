// ============================================================================
// lbp_seed.svh : named seeds for testbenches
// ============================================================================

`ifndef LBP_SEED_SVH
`define LBP_SEED_SVH

// 32-bit FNV-1a hash of the seed name
function automatic int unsigned lbp_seed_from_name(input string name);
  int unsigned hash;
  hash = 32'h811c_9dc5;
  for (int index = 0; index < name.len(); index++) begin
    hash = (hash ^ {24'd0, name[index]}) * 32'h0100_0193;
  end
  return hash;
endfunction

// Seed name from +seed_name=, baseline when absent
function automatic string lbp_seed_name();
  string name;
  if (!$value$plusargs("seed_name=%s", name)) begin
    name = "baseline";
  end
  return name;
endfunction

`endif

// Address draws of both RAM agents

`ifndef COMMON_RAM_AGENT_SVH
`define COMMON_RAM_AGENT_SVH

// A small pool of addresses gives reads right after writes, and both end
// addresses come up often
`define COMMON_RAM_RANDOM_ADDRESS \
  function automatic logic [ADDR_W-1:0] random_address(); \
    int pick; \
    pick = ($urandom_range(0, 3) == 0) ? \
        $urandom_range(0, DEPTH - 1) : ((DEPTH - 1) & ($urandom_range(0, 7) * 37)); \
    if ($urandom_range(0, 15) == 0) pick = ($urandom_range(0, 1) == 0) ? 0 : DEPTH - 1; \
    return ADDR_W'(pick); \
  endfunction

`endif

// Read DMA testbench memory contents and error map

package dof_rdma_tb_pkg;

  localparam longint unsigned HASH_MULT = 64'h9E37_79B9_7F4A_7C15;

  // Beat addresses (byte address / 16) that answer with an error
  bit bad_beats[longint unsigned];
  longint unsigned content_salt = 64'h0123_4567_89AB_CDEF;

  // Return the memory byte at an address
  function automatic logic [7:0] mem_byte(longint unsigned address);
    longint unsigned x;
    x = (address ^ content_salt) * HASH_MULT;
    x = x ^ (x >> 29);
    x = x * HASH_MULT;
    return x[47:40];
  endfunction

  function automatic bit is_bad(longint unsigned address);
    return bad_beats.exists(address >> 4);
  endfunction

  // Pick SLVERR or DECERR for a failing beat
  function automatic logic [1:0] bad_resp(longint unsigned address);
    return ((address >> 4) & 1) != 0 ? 2'b10 : 2'b11;
  endfunction

endpackage

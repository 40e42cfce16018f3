// Lowest-set-bit encoders for the CTA unit
package gsc_cta_pkg;

  import gsc_pkg::slot_t;
  import gsc_pkg::row_t;

  function automatic logic [1:0] first4(logic [3:0] vec);
    logic [1:0] index;
    index = '0;
    for (int i = 3; i >= 0; i--) if (vec[i]) index = 2'(i);
    return index;
  endfunction

  function automatic logic [2:0] first8(logic [7:0] vec);
    logic [2:0] index;
    index = '0;
    for (int i = 7; i >= 0; i--) if (vec[i]) index = 3'(i);
    return index;
  endfunction

  function automatic logic [3:0] first16(logic [15:0] vec);
    logic [3:0] index;
    index = '0;
    for (int i = 15; i >= 0; i--) if (vec[i]) index = 4'(i);
    return index;
  endfunction

  // Two-level wide encoders
  function automatic slot_t first32(logic [31:0] vec);
    logic [1:0] group;
    logic [3:0] group_any;
    for (int g = 0; g < 4; g++) group_any[g] = |vec[8*g+:8];
    group = first4(group_any);
    return {group, first8(vec[8*group+:8])};
  endfunction

  function automatic logic [5:0] first64(logic [63:0] vec);
    logic [1:0] group;
    logic [3:0] group_any;
    for (int g = 0; g < 4; g++) group_any[g] = |vec[16*g+:16];
    group = first4(group_any);
    return {group, first16(vec[16*group+:16])};
  endfunction

  function automatic row_t first256(logic [255:0] vec);
    logic [ 3:0] group;
    logic [15:0] group_any;
    for (int g = 0; g < 16; g++) group_any[g] = |vec[16*g+:16];
    group = first16(group_any);
    return {group, first16(vec[16*group+:16])};
  endfunction

endpackage

// Unit port widths of the full and the reduced sizes

`ifdef MNS_LAYOUT_SMALL
  localparam integer MODULES = 3;
  localparam integer N_CELLS = 1024;
  localparam integer CELL_W = 10;
  localparam integer ENQ_W = 67;
  localparam integer SIDE_W = 116;
  localparam integer HV_W = 176;
`else
  localparam integer MODULES = 33;
  localparam integer N_CELLS = 8192;
  localparam integer CELL_W = 13;
  localparam integer ENQ_W = 76;
  localparam integer SIDE_W = 193;
  localparam integer HV_W = 1536;
`endif

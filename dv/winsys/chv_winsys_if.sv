`default_nettype none

// which master drives the decoder's register writes: the host while it loads the decoder, else the manager
interface winsys_sel_if (input wire clk);
  logic host_owns;
endinterface

`default_nettype wire

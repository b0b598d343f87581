// The cover points reach into the RTL hierarchy, which a flat netlist does
// not have, so a netlist run counts none.
module btw_tb_cover;
endmodule

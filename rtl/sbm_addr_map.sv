// Placeholder; the unit owner replaces this file.
module sbm_addr_map;
endmodule

// Placeholder; the unit owner replaces this file.
module sbm_scheduler;
endmodule

// Placeholder; the unit owner replaces this file.
module sbm_reorder_cam;
endmodule

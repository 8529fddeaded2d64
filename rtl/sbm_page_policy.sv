// Placeholder; the unit owner replaces this file.
module sbm_page_policy;
endmodule

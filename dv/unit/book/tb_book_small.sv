// The book testbench at the instrument count of the formal builds
module tb_book_small;

  tb_book #(.BOOK_INSTRUMENTS(4)) u_tb ();

endmodule

// Writer of the coverage data of a unit testbench at its final call.
module mls_cover_write;

  import "DPI-C" function void mls_cover_write_file();

  final mls_cover_write_file();

endmodule

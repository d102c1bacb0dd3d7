// top: tbt_book
-f rtl/tbt_common.f
rtl/tbt_book_pkg.sv
rtl/tbt_book_rows.sv
rtl/tbt_book_array.sv
rtl/tbt_book_size.sv
rtl/tbt_book_events.sv
rtl/tbt_book_readback.sv
rtl/tbt_book_remap.sv
rtl/tbt_book_host.sv
rtl/tbt_book.sv

[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang tbt_pkg.sv tbt_ram_1rw.sv tbt_ram_1rw_tiles.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_book_pkg.sv tbt_book_rows.sv tbt_book_array.sv tbt_book_array_fv.sv --top tbt_book_array_fv
hierarchy -top tbt_book_array_fv
proc
flatten
prep -top tbt_book_array_fv

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1rw.sv
../../rtl/tbt_ram_1rw_tiles.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_book_pkg.sv
../../rtl/tbt_book_rows.sv
../../rtl/tbt_book_array.sv
tbt_book_array_fv.sv

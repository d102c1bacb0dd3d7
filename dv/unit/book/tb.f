-f rtl/tbt_book.f
dv/checkers/tbt_book_chk.sv
dv/checkers/tbt_book_cover.sv
dv/unit/book/tb_book_model.sv
dv/unit/book/tb_book.sv

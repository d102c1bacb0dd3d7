-f dv/unit/book/tb.f
dv/unit/book/tb_book_small.sv

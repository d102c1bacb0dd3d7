+define+TBT_SYNTH_MACROS
-f dv/macros/macros.f
-f dv/unit/common/tb_ram.f

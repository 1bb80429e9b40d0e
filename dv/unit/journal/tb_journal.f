-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/journal/journal.f
-f rtl/journal/journal_chk.f
dv/unit/journal/tb_journal.sv

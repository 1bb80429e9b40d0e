rtl/journal/hsm_journal_chk.sv
rtl/journal/hsm_journal_bind.sv

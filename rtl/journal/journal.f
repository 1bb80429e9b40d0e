rtl/journal/hsm_journal.sv

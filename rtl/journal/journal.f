rtl/journal/hsm_journal_bursts.sv
rtl/journal/hsm_journal.sv

-f rtl/fi.f
formal/mutants/ats_mutant_credit_entry_view.sv

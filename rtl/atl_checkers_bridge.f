rtl/checkers/atl_completer_chk.sv

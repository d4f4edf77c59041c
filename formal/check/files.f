formal/check/jpm_mem_idlist_check.sv
formal/check/jpm_scrub_wbq_check.sv
formal/check/jpm_fifo_check.sv
formal/check/jpm_check_bind.sv

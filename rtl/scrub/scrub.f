tk_scrub.sv

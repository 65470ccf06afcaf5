The port table of jc_lsu is not written yet.

The port table of jc_fp is not written yet.

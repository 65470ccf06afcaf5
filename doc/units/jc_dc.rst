The port table of jc_dc is not written yet.

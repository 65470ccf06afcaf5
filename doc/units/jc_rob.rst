The port table of jc_rob is not written yet.

The port table of jc_iq is not written yet.

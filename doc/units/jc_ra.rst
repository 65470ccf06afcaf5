The port table of jc_ra is not written yet.

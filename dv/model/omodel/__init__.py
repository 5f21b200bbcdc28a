"""Reference model of Omegna-LPM: table generator, brute-force LPM, builder and image walker."""

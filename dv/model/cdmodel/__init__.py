"""Reference model of the chromatic-dispersion compensator."""

"""Reference model of the equalizer."""

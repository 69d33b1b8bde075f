"""Reference model of the Bergenia-ZF engine."""

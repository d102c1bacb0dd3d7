"""Transaction-level reference model of Tabiteuea-T2T."""

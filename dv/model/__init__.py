"""Transaction-level reference model of Hunedoara-SCL."""

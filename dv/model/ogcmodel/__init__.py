"""Transaction-level reference model of the Ogeechee-SCL polar codec."""

"""Transaction-level reference model of the Suceava-OFDM demodulator."""

// APB driver and sequencer program helpers.

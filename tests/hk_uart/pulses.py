"""Pulse-train generators for hk_uart's pulse inputs: one bit mask of the inputs per cycle."""

import random


class PulseTrain:
    """Pulses on num_pulse inputs. mode: "off"; "every" (every input in every cycle); "random"
    (each input independently with probability, its own per input if a list is given);
    "bursts" (each input alternates runs of pulses in every cycle and silent runs, of random
    lengths up to burst_max); "cycles" (every input in the cycles of the set `at`)."""

    def __init__(self, num_pulse, mode="random", probability=0.1, seed=1, burst_max=40,
                 at=()):
        self.num_pulse = num_pulse
        self.mode = mode
        self.rng = random.Random(seed)
        if isinstance(probability, (int, float)):
            probability = [probability] * num_pulse
        self.probability = list(probability)
        assert len(self.probability) == num_pulse
        self.burst_max = burst_max
        self.at = set(at)
        self.burst_left = [0] * num_pulse
        self.burst_on = [False] * num_pulse
        self.cycle = 0

    @property
    def all_inputs(self):
        return (1 << self.num_pulse) - 1

    def __next__(self):
        cycle, self.cycle = self.cycle, self.cycle + 1
        if self.mode == "off":
            return 0
        if self.mode == "every":
            return self.all_inputs
        if self.mode == "cycles":
            return self.all_inputs if cycle in self.at else 0
        if self.mode == "random":
            return sum(1 << index for index, chance in enumerate(self.probability)
                       if self.rng.random() < chance)
        if self.mode == "bursts":
            mask = 0
            for index in range(self.num_pulse):
                if self.burst_left[index] == 0:
                    self.burst_on[index] = not self.burst_on[index]
                    self.burst_left[index] = self.rng.randint(1, self.burst_max)
                self.burst_left[index] -= 1
                mask |= self.burst_on[index] << index
            return mask
        raise ValueError(f"unknown pulse mode {self.mode}")

    def __iter__(self):
        return self


def popcounts(masks, num_pulse):
    """Pulses per input over a sequence of masks."""
    counts = [0] * num_pulse
    for mask in masks:
        for index in range(num_pulse):
            counts[index] += (mask >> index) & 1
    return counts

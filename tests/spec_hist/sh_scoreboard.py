"""Scoreboard of the spec_hist readout: collects the words accepted on the readout output,
splits them into readouts of HEADER_WORDS + NUM_BINS words, and compares each word and its
uncorrectable flag with the readout that the model predicted, in order. Also measures each
readout's duration (first valid to last accepted word)."""

from collections import deque


class ReadoutRecord:
    """One readout: header words, bin words and the uncorrectable flag of every word."""

    def __init__(self, words, flags, label=""):
        self.words = list(words)
        self.flags = list(flags)
        self.label = label

    def __len__(self):
        return len(self.words)


class Scoreboard:
    def __init__(self, header_words, num_bins, describe_word=None):
        self.header_words = header_words
        self.num_bins = num_bins
        self.length = header_words + num_bins
        self.expected = deque()
        self.current = []
        self.first_valid_cycle = None
        self.done = []               # (record, start cycle, end cycle)
        self.words_checked = 0
        self.describe_word = describe_word or (lambda index, word: f"word {index}")

    def expect(self, record):
        assert len(record) == self.length, \
            f"model readout of {len(record)} words, {self.length} expected"
        self.expected.append(record)

    def valid_seen(self, cycle):
        """out_valid high in cycle: the readout's clock starts at its first valid."""
        if not self.current and self.first_valid_cycle is None:
            self.first_valid_cycle = cycle

    def accept(self, cycle, word, flag):
        """One accepted word (valid and ready in cycle)."""
        index = len(self.current)
        assert self.expected, \
            f"cycle {cycle}: readout word {index} = {word:#x} with no readout predicted"
        record = self.expected[0]
        if word != record.words[index] or flag != record.flags[index]:
            raise AssertionError(
                f"cycle {cycle}: readout {record.label} {self.describe_word(index, word)}: "
                f"design {word:#x} flag {flag}, model {record.words[index]:#x} flag "
                f"{record.flags[index]}")
        self.current.append(word)
        self.words_checked += 1
        if len(self.current) == self.length:
            self.expected.popleft()
            self.done.append((record, self.first_valid_cycle, cycle))
            self.current = []
            self.first_valid_cycle = None

    def abandon(self):
        """Reset: a readout in progress and those predicted are dropped with the state."""
        self.current = []
        self.first_valid_cycle = None
        self.expected.clear()

    def idle(self):
        return not self.expected and not self.current

    def durations(self):
        """Cycles from the first valid to the last accepted word, inclusive, of each readout."""
        return [end - start + 1 for _, start, end in self.done]

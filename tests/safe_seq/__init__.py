"""safe_seq model, bench, stimulus generators and their pytest runners."""

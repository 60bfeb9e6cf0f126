"""Histogrammer smoke test."""

SEED = 101


def build(test):
    # Configure, clear both banks and enable bank 0
    cycle = test.start()

    # Offer binned records and a few rejects
    words = test.binned_words(150) + test.source(50, delayed=0.5)
    test.rng.shuffle(words)
    end = test.traffic(cycle, words, gaps=(0, 3))

    # Close the frame and read it back
    test.close_frame(end + 200, 0)
    test.finish()

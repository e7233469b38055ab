# Sphinx configuration of the Omaha-DSP specification. Building the documents is not part of
# CI; the sources are plain reStructuredText and also read with docutils alone.
project = "Omaha-DSP core complex"
author = "Omaha-DSP"
copyright = "2026, Omaha-DSP"
release = "0.1"
master_doc = "index"
extensions = []
exclude_patterns = ["_build"]
html_theme = "alabaster"

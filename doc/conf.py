# Sphinx configuration of the Fafnir-DMA documents; make doc builds them into build/doc.
project = "Fafnir-DMA"
release = "1.0.0"
version = release
master_doc = "index"
exclude_patterns = ["_build"]
html_theme = "alabaster"

.. include:: ../CHANGELOG.rst
